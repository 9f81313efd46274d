.. ============================================================================
.. interface.rst : ports, registers and telemetry of cpd_fpc_top
.. ============================================================================

Fine-Pointing Controller Interface
==================================

The controller is instantiated as cpd_fpc_top. It runs on the single clock
i_clk, and every input is sampled and every output changes on its rising
edge. Its widths are those of the package cpd_fpc_pkg. It has no
parameters.

1 Ports
-------

The ports are listed in the following table. Directions are seen from the
block.

================= ===== ====== =================================================
Port              Dir   Width  Description
================= ===== ====== =================================================
i_clk             in    1      Clock, 333 MHz
i_rst_n           in    1      Synchronous reset, active low
i_qd_valid        in    1      Sample present
i_qd_a            in    16     Quadrant A intensity, unsigned
i_qd_b            in    16     Quadrant B intensity, unsigned
i_qd_c            in    16     Quadrant C intensity, unsigned
i_qd_d            in    16     Quadrant D intensity, unsigned
o_fsm_valid       out   1      One-cycle pulse, new drive words
o_fsm_x           out   16     Drive word X, DAC format of OUT_CFG
o_fsm_y           out   16     Drive word Y, DAC format of OUT_CFG
o_off_valid       out   1      One-cycle pulse, new offload words
o_off_x           out   16     Offload word X, two's complement
o_off_y           out   16     Offload word Y, two's complement
o_tlm_tvalid      out   1      Telemetry AXI4-Stream
i_tlm_tready      in    1
o_tlm_tdata       out   64
o_tlm_tlast       out   1      Second beat of a record
i_axil_awvalid    in    1      AXI4-Lite slave, 12-bit byte address
o_axil_awready    out   1
i_axil_awaddr     in    12
i_axil_awprot     in    3      Ignored
i_axil_wvalid     in    1
o_axil_wready     out   1
i_axil_wdata      in    32
i_axil_wstrb      in    4      Write byte strobes
o_axil_bvalid     out   1
i_axil_bready     in    1
o_axil_bresp      out   2      OKAY (0) or SLVERR (2)
i_axil_arvalid    in    1
o_axil_arready    out   1
i_axil_araddr     in    12
i_axil_arprot     in    3      Ignored
o_axil_rvalid     out   1
i_axil_rready     in    1
o_axil_rdata      out   32
o_axil_rresp      out   2      OKAY (0) or SLVERR (2)
o_irq             out   1      Interrupt, active high, level
================= ===== ====== =================================================

Timing of the outputs, for a tick in cycle t (the cycle in which the
update's last sample is taken, or the timeout cycle): o_fsm_valid is high
in cycle t + 60 and o_off_valid, when the tick presents the offload, in
cycle t + 62. o_fsm_x, o_fsm_y, o_off_x and o_off_y hold between pulses.

2 AXI4-Lite Slave
-----------------

The slave behaves as the decoder's (Interface chapter, AXI4-Lite slave).
Addresses are byte addresses of 32-bit registers and bits [1:0] are
ignored. The slave holds one write and one read at a time. A write address
and write data are accepted independently, each when its ready is high.
The register takes the new value, and o_axil_bvalid rises, in the cycle
after the later of the two handshakes. That later handshake cycle is the
cycle in which the write is accepted, which is the cycle the Fine-Pointing
Controller chapter refers to. Byte strobes apply to every read-write
field, and a byte whose strobe is low keeps its value. An action bit acts
only when the byte holding it is strobed. Read data are sampled in the
cycle the read address is accepted and o_axil_rvalid rises in the next
cycle. The readies depend only on i_rst_n and internal registers.

The responses are given in the following table.

================================ ============ ================================
Access                           Response     Effect
================================ ============ ================================
Read or write of a register      OKAY         As the register map states
Write to a read-only register    OKAY         Ignored
Write of MODE with a code above  SLVERR       Ignored
4
Any other address                SLVERR       Reads zero, write ignored
================================ ============ ================================

3 Register Map
--------------

The control and status registers are given in the following table. Types
are RO (read-only), RW, W1 (action, write one, reads as stated) and W1C.

======= ============== ==== ================================================
Address Name           Type Content
======= ============== ==== ================================================
0x000   ID             RO   0x46504331
0x004   VERSION        RO   0x00010000
0x008   CTRL           W1   [0] COMMIT, reads 0. [1] SRST, reads 1 while the
                            soft reset lasts. [2] CNT_CLR, reads 0
0x00C   MODE           RW   Write: [2:0] requested mode. Read: [2:0] current
                            mode, [4] request pending, [5] hold entered by
                            loss of signal, 0 outside HOLD
0x010   STATUS         W1C  [7:0] status bits (W1C). [16] COMMIT_PENDING
                            (RO). [17] SRST_BUSY (RO)
0x014   IRQ_MASK       RW   [7:0] one enables the status bit, reset 0
0x018   OPEN_X         RW   [15:0] OPEN drive X, signed, reset 0
0x01C   OPEN_Y         RW   [15:0] OPEN drive Y, signed, reset 0
0x020   LAST_ERR       RO   [15:0] e_x, [31:16] e_y of the last tick
0x024   LAST_SIGMA     RO   [29:0] Σ of the last tick
0x028   LAST_DRIVE     RO   [15:0] X, [31:16] Y, last words issued, two's
                            complement
0x040   CNT_TICK       RO   Ticks
0x044   CNT_DARK       RO   Dark ticks, both kinds
0x048   CNT_TIMEOUT    RO   Timeout ticks
0x04C   CNT_OVERRUN    RO   Updates dropped as overruns
0x050   CNT_TLM_DROP   RO   Telemetry records dropped
0x054   CNT_LIMIT      RO   Limit hits
0x058   CNT_ACQ        RO   Entries to TRACK
0x05C   CNT_LOS        RO   Entries to HOLD by loss of signal
0x060   CNT_SCAN_FAIL  RO   Spiral ends
0x070   STAT_MSX       RO   Mean square of e'_x over the last window
0x074   STAT_MSY       RO   Mean square of e'_y over the last window
0x078   STAT_SEQ       RO   Windows latched since reset
======= ============== ==== ================================================

The mode codes are IDLE 0, OPEN 1, SCAN 2, TRACK 3 and HOLD 4. The status
bits [7:0] are, from bit 0: ACQ, LOS, SCAN_FAIL, OVERRUN, TLM_DROP, LIMIT,
COMMIT_DONE and COMMIT_REFUSED. LAST_ERR, LAST_SIGMA and LAST_DRIVE change
when a tick's drive words are issued. The statistics registers and STAT_SEQ
are 0 after a hard reset.

4 Loop Set
----------

The loop set is written into the shadow set and read back from it, and it
reaches the hardware only through a commit (Fine-Pointing Controller
chapter, Parameters and Commit). Its registers are given in the following
table. Signed fields are two's complement, and bits outside the fields read
zero.

======= ============ ================================================ ==========
Address Name         Fields                                           Reset
======= ============ ================================================ ==========
0x100   SPU          [11:0] samples per update minus one              0
0x104   TICK_TO      [23:0] timeout in cycles, at least 128           0x010000
0x108   DARK_A       [27:0] dark offset of quadrant A per update      0
0x10C   DARK_B       [27:0]                                           0
0x110   DARK_C       [27:0]                                           0
0x114   DARK_D       [27:0]                                           0
0x118   SIG_MIN      [29:0] signal minimum, at least 16               16
0x11C   ACQ_THR      [29:0] acquisition threshold on Σ                256
0x120   SETPOINT     [15:0] SP_X, [31:16] SP_Y, Q1.15                 0
0x124   MAT00        [23:0] matrix entry, signed                      0
0x128   MAT01        [23:0]                                           0
0x12C   MAT10        [23:0]                                           0
0x130   MAT11        [23:0]                                           0
0x134   INT_DB       [15:0] integrator deadband, data units           0
0x138   OUT_CFG      [0] DAC_OFFSET, [11:8] OFF_K, [15:12] OFF_DEC,    0
                     [19:16] TLM_DEC, [20] TLM_EN, [28:24] STAT_W
0x13C   LIMIT_X      [15:0] LO, [31:16] HI, signed                    0x7FFF8000
0x140   LIMIT_Y      [15:0] LO, [31:16] HI, signed                    0x7FFF8000
0x144   SLEW         [15:0] slew bound in drive LSB per tick          0xFFFF
0x148   PARK         [15:0] X, [31:16] Y, signed                      0
0x14C   SCAN_CTR     [15:0] SCAN_CX, [31:16] SCAN_CY, signed          0
0x150   SCAN_CFG     [15:0] SCAN_STEP, unsigned, [21:16] SCAN_RINGS,  0
                     [24] SCAN_RESTART, [25] HOLD_TO_SCAN
0x154   DWELL_ACQ    [15:0] SCAN_DWELL, [23:16] ACQ_N                 0x00010001
0x158   LOS_HOLD     [15:0] LOS_N, [31:16] HOLD_MAX                   0x00000001
0x15C   SECT_X       section s of axis X in [8s+4:8s]: [2:0] shift,   0x08080808
                     [3] bypass, [4] integrator
0x160   SECT_Y       the same for axis Y                              0x08080808
0x200   COEF         coefficient c of section s of axis a at          0
        to 0x2FC     0x200 + 0x80 a + 0x20 s + 4 c, c = 0 to 4 for
                     b0, b1, b2, a1, a2, [23:0] signed
======= ============ ================================================ ==========

Writes of TICK_TO below 128 store 128 and writes of SIG_MIN below 16 store
16, which the read-back shows. The words at 0x214 to 0x21C of every section
block (c = 5 to 7) are unmapped. The reset set has every section bypassed
and a zero matrix, so the law's output is its base.

5 Telemetry Records
-------------------

A record has two beats, whose fields are given in the following tables.
Beat 0 leaves first with o_tlm_tlast low, and beat 1 has o_tlm_tlast high.

Beat 0:

======== ======================================================
Bits     Field
======== ======================================================
[29:0]   Σ of the tick (0 on a timeout tick)
[30]     Dark tick
[31]     Timeout tick
[47:32]  e_x, Q1.15 (0 on a dark tick)
[63:48]  e_y, Q1.15 (0 on a dark tick)
======== ======================================================

Beat 1:

======== ======================================================
Bits     Field
======== ======================================================
[15:0]   Drive word X issued on the tick, two's complement
[31:16]  Drive word Y issued on the tick, two's complement
[34:32]  Mode of the tick
[35]     The law ran on the tick
[36]     over_hi or under_lo on axis X
[37]     over_hi or under_lo on axis Y
[38]     The tick made a pending set active
[39]     Zero
[63:40]  Tick number, low 24 bits
======== ======================================================

The stream follows AXI4-Stream. Once o_tlm_tvalid is high, it, o_tlm_tdata
and o_tlm_tlast hold until i_tlm_tready is high. With i_tlm_tready held
high, a record's two beats leave in consecutive cycles.
