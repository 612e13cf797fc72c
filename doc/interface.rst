..
   ==========================================================================
   interface.rst : ports, registers, reset and access rules
   ==========================================================================

=====================================
Marmolada-VRM Interface Specification
=====================================

1 Ports
=======

The top-level module ``mrm_top`` has one clock and one reset. The power-stage
status lines are asynchronous and pass through two-flop synchronizers. Every
other input is synchronous to ``i_clk``. The ports are listed below, with
N = 8 phases.

=====================  =====  ======  ==================================================
Port                   Dir    Width   Description
=====================  =====  ======  ==================================================
``i_clk``              in     1       Clock, 360 MHz target
``i_rst_n``            in     1       Synchronous reset, active low
``i_axil_awvalid``     in     1       Write address valid
``o_axil_awready``     out    1       Write address ready
``i_axil_awaddr``      in     12      Write byte address
``i_axil_awprot``      in     3       Accepted and ignored
``i_axil_wvalid``      in     1       Write data valid
``o_axil_wready``      out    1       Write data ready
``i_axil_wdata``       in     32      Write data
``i_axil_wstrb``       in     4       Write byte strobes
``o_axil_bvalid``      out    1       Write response valid
``i_axil_bready``      in     1       Write response ready
``o_axil_bresp``       out    2       Write response
``i_axil_arvalid``     in     1       Read address valid
``o_axil_arready``     out    1       Read address ready
``i_axil_araddr``      in     12      Read byte address
``i_axil_arprot``      in     3       Accepted and ignored
``o_axil_rvalid``      out    1       Read data valid
``i_axil_rready``      in     1       Read data ready
``o_axil_rdata``       out    32      Read data
``o_axil_rresp``       out    2       Read response
``i_imon_valid``       in     N       IMON strobe per phase, at most once every 8 cycles
``i_imon_data``        in     N x 12  IMON code, code = 2048 + 16 x I (A)
``i_verr_valid``       in     1       Output-error ADC strobe
``i_verr_data``        in     10      Vout minus the reference, signed, 0.5 mV
``i_vin_valid``        in     1       Vin ADC strobe
``i_vin_data``         in     12      Vin, unsigned, 5 mV
``i_phase_ready``      in     N       Power-stage ready, asynchronous
``i_phase_fault``      in     N       Power-stage fault, asynchronous
``o_pwm``              out    N x 2   Phase output: TRI = 0, LOW = 1, HIGH = 2
``o_phase_en``         out    N       Power-stage enable
``o_irq``              out    1       Interrupt, level, active high
=====================  =====  ======  ==================================================

``o_pwm``, ``o_phase_en`` and ``o_irq`` come straight from flops. The analog
reference of the error ADC is outside the block and must equal VREF, which
the block uses only for the feedforward. The encoding 3 of ``o_pwm`` is never
driven.

2 Reset
=======

The block has one clock domain, so a reset always resets the whole block.
Every register of the block is reset on the first clock edge at which
``i_rst_n`` is low. Edge t is the rising clock edge that ends cycle t. If
``i_rst_n`` is first sampled high at edge r, the internal reset is released
in cycle r + 2.

While the block is in reset, and in every cycle in which ``i_rst_n`` is low,
the behaviour at the ports is the following.

* Every AXI ready is low, so no transfer is accepted.
* A pending read or write response is lost. The master must not expect it.
* ADC and IMON strobes are ignored.
* Every ``o_pwm`` is TRI and every ``o_phase_en`` is low from the first edge
  at which ``i_rst_n`` is low.
* ``o_irq`` is low from the first edge at which ``i_rst_n`` is low.

The registers take their reset values, and the telemetry registers read zero
(FF and SHARE included) until the units write them. The time base restarts
from zero, the hint table and the event log are empty, every cause is clear
and RAIL_EN is clear. An AXI request present in cycle r + 2 is accepted at
edge r + 2.

3 Bus Behaviour
===============

The slave accepts the write address and the write data independently, in any
order, and holds at most one write and one read in progress. A write takes
effect, and its response is given, once both have arrived. The read and write
paths are independent.

Let a be the edge at which the later of the write address and the write data
is accepted. The register file takes the write in cycle a + 1, a register
holds its new value from cycle a + 2, and BVALID rises in cycle a + 3. A
HINT_CMD push instead gives its response when the hint table has answered
(Block Specification, section 10.1). A write of one to a cause acts in cycle
a + 2, so the cause reads clear from cycle a + 3 unless hardware sets it in
cycle a + 2, which wins (Block Specification, section 11.3).

A write to an address that is not in the map, or a read of one, gets DECERR and
has no effect. SLVERR is given, with no effect, in the cases below.

* A write to a read-only register.
* A write of a value outside the range of a field that has one (PERIOD,
  N_CFG, N_MIN, EST_K, SKIP_MARGIN, SETTLE_BAND, SETTLE_COUNT, LL_K).
* A write to a command register (COEF_COMMIT, HINT_CMD, HINT_CANCEL, TIME_HI)
  with any byte strobe clear.
* A COEF_COMMIT while a commit is pending.
* A HINT_CMD push that is refused (Block Specification, section 10.1).
* A write of TIME_HI while the hint table is not empty.

Any other write updates only the bytes whose strobes are set. A read of a
write-only register returns zero with OKAY.

4 Access Conflicts
==================

Requests that meet on one register or resource have the outcomes below.

=====================================================  ===================================================
Requests                                               Outcome
=====================================================  ===================================================
Read and write of one register in flight together      Order is free: the read returns the old or the new
                                                       value
Hardware sets a cause in the cycle a write clears it   The cause stays set
A rail cause latches in the cycle RAIL_EN is written   RAIL_EN is cleared
HINT_EVENT read while an event is logged               The read pops the oldest event; the new one is kept
HINT_CMD or HINT_CANCEL while the table fires or       Handled one per cycle in the order the table takes
retires a hint                                         them; each hint still gets exactly one outcome
COEF_COMMIT and a bank change at one update boundary   One shift, to the g of the bank active after the
                                                       boundary (Block Specification, section 5.8)
BANK_MAP write that changes the bank of the present    A bank change, raised by the phase manager and
switching count                                        judged like any other (Block Specification,
                                                       sections 5.8 and 8.3)
Shadow coefficient write while a commit is pending     Changes the shadow set only. The commit keeps the
                                                       set taken in the cycle of its own write
TIME_LO read capture and TIME_HI read                  TIME_HI returns the high word captured by the most
                                                       recent TIME_LO read
=====================================================  ===================================================

5 Register Map
==============

Every register is 32 bits wide at a word-aligned byte address. Bits not
listed read zero and ignore writes. Times are in clock ticks. The access
types are RW (read and write), RO (read only), W1C (write one to clear), WO
(write only, reads zero) and CMD (a write performs an action).

5.1 Control and configuration
-----------------------------

The control and configuration registers are listed below.

========  =================  ======  ==========  ================================================
Offset    Name               Access  Reset       Fields
========  =================  ======  ==========  ================================================
0x000     ID                 RO      0x4D524D31  Block identifier
0x004     CTRL               RW      0           [0] RAIL_EN, [1] AUTO, [2] SKIP_EN, [3] LL_EN,
                                                 [4] PREFETCH_EN, [5] SLOPE_EN
0x008     PHASE_CFG          RW      0x0000FF18  [3:0] N_CFG (1 to 8), [7:4] N_MIN (1 to 8),
                                                 [15:8] POPULATED mask
0x00C     PERIOD             RW      360         [9:0] P in clock counts (360 to 900)
0x010     MIN_TIME           RW      0x0000120B  [7:0] MIN_ON, [15:8] MIN_OFF, in counts
0x014     DUTY_LIM           RW      0x40000000  [15:0] DUTY_MIN, [31:16] DUTY_MAX, Q0.16
0x018     VREF               RW      9600        [15:0] reference, 78.125 uV
0x01C     SS_STEP            RW      0x00400040  [15:0] ramp step per update, Q0.16,
                                                 [31:16] SS_TIMEOUT, in 256 updates
0x020     RLL                RW      0           [15:0] load line, 2^-10 mOhm,
                                                 [19:16] LL_K, droop filter (0 to 10)
0x024     BANK_MAP           RW      0           [2n-1:2n-2] bank for n switching phases
0x028     COEF_COMMIT        CMD     0           Write [1:0] bank to commit. Read [8] PENDING
0x030     COEF_KI            RW      0           [23:0] shadow ki
0x034     COEF_B0            RW      0           [23:0] shadow b0
0x038     COEF_B1            RW      0           [23:0] shadow b1
0x03C     COEF_B2            RW      0           [23:0] shadow b2
0x040     COEF_A1            RW      0           [23:0] shadow a1
0x044     COEF_A2            RW      0           [23:0] shadow a2
0x048     COEF_G             RW      0           [23:0] shadow g, DC gain of P
0x050     FP_ENTRY           RW      0xFFFF      [15:0] fast-path entry, e units, unsigned
0x054     FP_EXIT            RW      0           [15:0] fast-path exit, e units, signed
0x058     FP_SLOPE           RW      0xFFFF      [15:0] fast-path slope, e units, unsigned
0x05C     FP_TIME            RW      0x00400002  [15:0] FP_MAX_ON, [31:16] FP_HOLDOFF, updates
0x0B8     FP_SETTLE          RW      0x00190100  [11:0] SETTLE_BAND, e units (128 to 512),
                                                 [23:16] SETTLE_COUNT, updates (10 to 255)
0x060     EST_CFG            RW      10          [4:0] EST_K (6 to 16)
0x064     HYST               RW      0           [15:0] shed hysteresis, 1/64 A, unsigned
0x068     DWELL              RW      36000       Shed dwell, ticks (Block Specification,
                                                 section 8.5)
0x06C     ADD_TH_A           RW      0           [15:0] ADD_TH[2], [31:16] ADD_TH[3], 1/64 A,
                                                 unsigned
0x070     ADD_TH_B           RW      0           [15:0] ADD_TH[4], [31:16] ADD_TH[5], unsigned
0x074     ADD_TH_C           RW      0           [15:0] ADD_TH[6], [31:16] ADD_TH[7], unsigned
0x078     ADD_TH_D           RW      0           [15:0] ADD_TH[8], unsigned
0x080     WAKE_TIMEOUT       RW      36000       Wake timeout
0x084     WAKE_DEFAULT       RW      10800       [19:0] wake latency before the first measurement
0x088     OFF_MIN            RW      3600        Minimum time off after the enable falls
0x08C     STUCK_TIMEOUT      RW      36000       Ready-stuck timeout
0x090     BAL_GAIN           RW      0           [15:0] BAL_KP, [31:16] BAL_KI
0x094     BAL_LIM            RW      0           [14:0] trim limit, duty LSB
0x098     SENSE_CFG          RW      0x00000026  [3:0] AVG_SHIFT, [7:4] VIN_SHIFT, [11:8] ERR_SHIFT
0x09C     ZC_TH              RW      0           [15:0] zero-cross threshold, 1/64 A, signed
0x0A0     OC_CFG             RW      8           [7:0] OC_COUNT, truncated periods to a fault
0x0A4     OV_CFG             RW      0x000400C8  [9:0] OV_TH, signed error LSB, [23:16] OV_COUNT
0x0A8     UV_CFG             RW      0x00040338  [9:0] UV_TH, signed error LSB, [23:16] UV_COUNT
0x0AC     VINUV_CFG          RW      0x06407080  [15:0] VINUV_TH, [31:16] VINUV_HYST, Q12.4 of 5 mV
0x0B0     HINT_CFG           RW      2           [3:0] HINT_MARGIN, periods
0x0B4     SKIP_MARGIN        RW      0x00720010  [11:0] SKIP_MARGIN, fixed part of the
                                                 output-rule margin, e units (2^-7 mV),
                                                 1 to 4095, [23:16] SKIP_K, pulse gain
                                                 of the margin, 2^-16 e units per
                                                 1/64 A and clock count
0x0C0+4p  CAL[p]             RW      0x08004000  [15:0] GAIN Q2.14, [27:16] OFFSET
0x0E0+4p  OC_LIMIT[p]        RW      0xFFF       [11:0] raw overcurrent limit
========  =================  ======  ==========  ================================================

The time fields without a bit range use all 32 bits. The seven coefficient
registers read back sign-extended from bit 23. Address bits [1:0] are ignored.
A range check applies to the field after the byte strobes are merged.

5.2 Status and causes
---------------------

The status, cause and time registers are listed below.

========  =================  ======  ==========  ================================================
Offset    Name               Access  Reset       Fields
========  =================  ======  ==========  ================================================
0x100     STATUS             RO      0x00FF0018  [1:0] loop state (OFF 0, WAIT 1, SOFT_START 2,
                                                 CLOSED 3), [2] FAST, [3] FF_STALE, [4] VIN_UV,
                                                 [5] RAMP_CLOSED (soft start on its closed
                                                 ramp), [11:8] switching count, [15:12] target count,
                                                 [23:16] usable mask, [31:24] switching mask
0x104     RAIL_CAUSE         W1C     0           [0] OV, [1] UV, [2] VIN_UV, [3] NO_PHASE,
                                                 [4] SS_TIMEOUT
0x10C     IRQ_EN             RW      0           [4:0] rail causes, [12:8] phase causes (any
                                                 phase), [16] HINT_EVENT, [17] HINT_ERROR
0x110     IRQ_STATUS         RO      0           [4:0] rail causes, [15:8] phases with a cause,
                                                 [16] log not empty, [17] hint sticky error
0x114     DROP_COUNT         RW      0           [15:0] dropped error samples. Any write clears
                                                 it, whatever its byte strobes
0x118     TIME_LO            RW      0           Read: low word, captures the high word.
                                                 Write: stages the low word of a load
0x11C     TIME_HI            CMD     0           Read: [15:0] captured high word.
                                                 Write: loads {[15:0], staged low word}
0x120+4p  PHASE_CAUSE[p]     W1C     0           [0] OVERCURRENT, [1] STAGE_FAULT,
                                                 [2] READY_LOST, [3] WAKE_TIMEOUT,
                                                 [4] READY_STUCK
========  =================  ======  ==========  ================================================

STATUS reads 0x00FF0018 in reset (OFF, FF_STALE, VIN_UV, usable 0xFF, target
count 0). The target count follows the usable count two cycles after the
internal reset is released, so with i_rst_n first sampled high at edge r and
no input sample yet, a read accepted at edge r + 2 returns 0x00FF0018 and one
accepted at edge r + 3 or later returns 0x00FF8018 (target count 8).

``o_irq`` is high when a rail cause, or a phase cause of any phase, is set with
its enable bit set, when HINT_EVENT is enabled and the log is not empty, or
when HINT_ERROR is enabled and a hint sticky flag is set. The phase cause
enables [12:8] follow the bit order of PHASE_CAUSE. ``o_irq`` is registered
and follows its sources by one cycle.

5.3 Telemetry
-------------

The telemetry registers are read only and are listed below.

========  =================  ======  ================================================
Offset    Name               Access  Fields
========  =================  ======  ================================================
0x140+4p  PHASE_STATUS[p]    RO      [2:0] state (OFF 0, WAKING 1, RAMP_IN 2, ON 3,
                                     RAMP_OUT 4, OFF_WAIT 5), [7:4] weight,
                                     [8] enable, [9] synchronized ready, [10] usable,
                                     [31:12] wake latency
0x160+4p  IMON_AVG[p]        RO      [15:0] calibrated average, s16 1/64 A,
                                     [31:16] raw average Q12.4
0x180+4p  TRIM[p]            RO      [15:0] trim, s16 Q0.16
0x1A0     ITOTAL             RO      Total current, s20 1/64 A, sign-extended
0x1A4     VIN_FILT           RO      [15:0] filtered Vin, Q12.4 of 5 mV
0x1A8     FF                 RO      [23:0] feedforward, Q0.24
0x1AC     DUTY               RO      [15:0] duty command, Q0.16
0x1B0     COMP_U             RO      u, s24 Q2.22, sign-extended
0x1B4     COMP_I             RO      Integrator, s24 Q2.22, sign-extended
0x1B8     EST                RO      Load estimate, s20 1/64 A, sign-extended
0x1BC     SHARE              RO      [23:0] sharing quotient, 1/64 A
========  =================  ======  ================================================

5.4 Hints
---------

The hint registers are listed below.

========  =================  ======  ==========  ================================================
Offset    Name               Access  Reset       Fields
========  =================  ======  ==========  ================================================
0x200     HINT_TS_LO         RW      0           Low word of the timestamp of the next push
0x204     HINT_TS_HI         RW      0           [15:0] high word of that timestamp
0x208     HINT_CMD           CMD     0           Write: [5:0] tag, [15:6] load in 0.25 A,
                                                 [31:16] duration in 256 ticks; pushes.
                                                 Read: [2:0] result of the last push
0x20C     HINT_CANCEL        CMD     0           Write: [5:0] tag. Reads zero
0x210     HINT_EVENT         RO      0           Read pops the oldest event: [31] valid,
                                                 [10:8] outcome, [5:0] tag. An empty log reads 0
0x214     HINT_STATUS        W1C     0           [4:0] live hints (RO), [13:8] logged events
                                                 (RO), [20:16] sticky flags W1C: FULL,
                                                 TAG_LIVE, PREFETCH_OFF, TOO_FAR, NO_LOG
0x218     HINT_DROPS         RW      0           [15:0] dropped events. Any write clears it,
                                                 whatever its byte strobes
========  =================  ======  ==========  ================================================

The push results of HINT_CMD are OK 0, EXPIRED 1, FULL 2, TAG_LIVE 3,
PREFETCH_OFF 4, TOO_FAR 5 and NO_LOG 6. The event outcomes are ACTED 1,
ACTED_LATE 2, EXPIRED 3, CANCELLED 4, RELEASED 5 and CANCEL_MISS 6.

6 Software Header
=================

The register offsets and fields are also given as C macros in the register
header of the block, ``sw/mrm_regs.h``.
