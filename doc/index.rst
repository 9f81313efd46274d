.. ============================================================================
.. index.rst : Cannes-SCPPM datasheet
.. ============================================================================

Cannes-SCPPM Datasheet
======================

.. toctree::
   :numbered:
   :maxdepth: 2

   spec/overview
   spec/format
   spec/timing
   spec/acquisition
   spec/estimation
   spec/buffers
   spec/decoder
   spec/control
   spec/formal
   interface
   fpc/controller
   fpc/interface
   fpc/verification
   fpc/formal
   verification
   design_review
