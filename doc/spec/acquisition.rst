.. ============================================================================
.. acquisition.rst : preamble fold, sync and new-preamble watch
.. ============================================================================

Acquisition
===========

cpd_acq folds the events of the preamble over 9 rate hypotheses, from
−50 ppm to +50 ppm in steps of 12.5 ppm, each with its own NCO. The fold
uses quarter-slot bins over the 20-slot preamble symbol, 80 bins for each
hypothesis. The peak over hypotheses and bins gives the rate and the pulse
phase, which preset the tracking NCO. The sync marker is then correlated
against a threshold equal to the larger of a floor scaled by the peak signal
and a multiple of the background, both measured in the fold. cpd_acq is
absent in the EN_ACQ = 0 build.

New-preamble watch
------------------

The fold keeps running during the payload and reports a new preamble, which
ends a burst that stopped early. The fold is cleared at the first payload
symbol, so that preamble energy of the current burst does not carry into
the watch. Scrambling of the user data (section 2) keeps regular user data,
including all-zero data, from producing the long runs of one PPM symbol
that would look like a preamble.
