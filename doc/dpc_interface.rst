..
   ==========================================================================
   dpc_interface.rst : DPC ports, registers, reset and access rules
   ==========================================================================

===========================
DPC Interface Specification
===========================

1 Ports
=======

The top-level module ``mrm_dpc_top`` has one clock and one reset. The alert
input is asynchronous and passes through a two-flop synchronizer. The other
inputs are synchronous to ``i_clk``. The parameters NS (sensors, 1 to 8) and NC
(clusters, 2 to 16, a power of two) set the port widths. The ports are listed
below with the release values NS = 8 and NC = 16.

=====================  =====  =======  ================================================
Port                   Dir    Width    Description
=====================  =====  =======  ================================================
``i_clk``              in     1        Clock, 360 MHz target
``i_rst_n``            in     1        Synchronous reset, active low
``i_axil_awvalid``     in     1        Write address valid
``o_axil_awready``     out    1        Write address ready
``i_axil_awaddr``      in     12       Write byte address
``i_axil_awprot``      in     3        Accepted and ignored
``i_axil_wvalid``      in     1        Write data valid
``o_axil_wready``      out    1        Write data ready
``i_axil_wdata``       in     32       Write data
``i_axil_wstrb``       in     4        Write byte strobes
``o_axil_bvalid``      out    1        Write response valid
``i_axil_bready``      in     1        Write response ready
``o_axil_bresp``       out    2        Write response
``i_axil_arvalid``     in     1        Read address valid
``o_axil_arready``     out    1        Read address ready
``i_axil_araddr``      in     12       Read byte address
``i_axil_arprot``      in     3        Accepted and ignored
``o_axil_rvalid``      out    1        Read data valid
``i_axil_rready``      in     1        Read data ready
``o_axil_rdata``       out    32       Read data
``o_axil_rresp``       out    2        Read response
``i_sns_valid``        in     NS       Sensor sample valid, one per sensor
``i_sns_code``         in     NS x 8   Sensor code, 2 mV per LSB above 0.5 V
``i_tlm_valid``        in     1        Telemetry strobe
``i_tlm_volt``         in     16       Rail voltage, 2^-13 V per LSB
``i_tlm_curr``         in     16       Rail current, 2^-6 A per LSB
``i_alert``            in     1        External alert, active high, asynchronous
``o_issue_en``         out    NC       Issue enable per cluster, high to issue
``o_level``            out    NC x 9   Applied level per cluster, 0 to 256
``o_irq``              out    1        Interrupt, level, active high
=====================  =====  =======  ================================================

``o_issue_en``, ``o_level`` and ``o_irq`` come straight from flops. A sensor
code and a telemetry sample are taken only in a cycle in which their valid
bit is high.

2 Bus Behaviour
===============

The slave accepts the write address and the write data independently, in any
order, and holds at most one write and one read in progress. A write takes
effect, and its response is given, once both have arrived. The read and write
paths are independent. The edge at which a write takes effect and the cycle
whose values a read returns are given in the DPC Block Specification, section
2.2.

A write to an address that is not in the map, or a read of one, gets DECERR
and has no effect. The map has room for 8 sensors and 16 clusters, and the
per-sensor and per-cluster registers of a sensor at or above NS or a cluster
at or above NC are not in the map. SLVERR is given, with no effect, in the
cases below.

* A write to a read-only register other than PEAK_CURR.
* A write that leaves a field outside its range (section 3).
* A write of THRESH that does not keep TH1 >= TH2 >= TH3.

Any other write updates only the bytes whose strobes are set. A range or
order check applies to the whole register after the byte strobes are merged,
and a refused write changes no field of that register. Address bits [1:0]
are ignored. Bits not listed read zero and ignore writes, and so do the bits
of a sensor at or above NS or a cluster at or above NC inside a shared
register (SNS_EN, CLASS_MAP, CAUSE, IRQ_EN, STATUS and the MASK field of
CLUSTER).

3 Register Map
==============

Each register is 32 bits wide at a word-aligned byte address. Levels count
blocked cycles out of 256. The access types are RW (read and write), RO
(read only), W1C (write one to clear), RC (read only, a read clears) and WC
(read only, a write of any value clears).

3.1 Control and configuration
-----------------------------

The control and configuration registers are listed below. A write of a value
outside the range given in the Fields column is refused.

========  =================  ======  ==========  ================================================
Offset    Name               Access  Reset       Fields
========  =================  ======  ==========  ================================================
0x000     ID                 RO      0x4D524450  Block identifier
0x004     CTRL               RW      0           [0] EN, [1] DROOP_EN, [2] PL1_EN, [3] PL2_EN,
                                                 [4] ICC_EN, [5] ALERT_EN
0x014     SNS_EN             RW      0           [7:0] enable per sensor
0x018     THRESH             RW      0           [7:0] TH1, [15:8] TH2, [23:16] TH3,
                                                 TH1 >= TH2 >= TH3
0x01C     SEV_LEVEL1         RW      0x40        [8:0] level at severity 1 (0 to 256)
0x020     SEV_LEVEL2         RW      0x80        [8:0] level at severity 2 (0 to 256)
0x024     SEV_LEVEL3         RW      0x100       [8:0] level at severity 3 (0 to 256)
0x028     STALE_CFG          RW      0x00020000  [15:0] TIMEOUT in cycles (0 turns it off),
                                                 [17:16] SEV, severity of a stale sensor
0x02C     ALERT_LEVEL        RW      0x100       [8:0] level while the alert is high
                                                 (0 to 256)
0x030     HOLD               RW      0x100       [15:0] hold time in cycles
0x034     RELEASE            RW      0x00100008  [8:0] STEP, level per fall (1 to 256),
                                                 [31:16] INTERVAL in cycles (1 to 65535)
0x038     CLASS_MAP          RW      0           [2c+1:2c] class of cluster c
0x03C     TLM_TIMEOUT        RW      0           [15:0] telemetry timeout in cycles
                                                 (0 turns it off)
0x040+4k  CEIL[k]            RW      0x100       [8:0] ceiling of class k (0 to 256)
0x050     SAFE_DEMAND        RW      0           [12:0] demand while telemetry is stale
                                                 (0 to 4096)
0x054     AVG_K              RW      0x00000C04  [4:0] K_SHORT (0 to 20), [12:8] K_LONG
                                                 (0 to 20)
0x058     PL1_LIMIT          RW      0x1FFFFF    [20:0] limit on AVG_LONG, power LSB
0x05C     PL1_KP             RW      0           [15:0] kp
0x060     PL1_KI             RW      0           [15:0] ki
0x064     PL2_LIMIT          RW      0x1FFFFF    [20:0] limit on AVG_SHORT, power LSB
0x068     PL2_KP             RW      0           [15:0] kp
0x06C     PL2_KI             RW      0           [15:0] ki
0x070     ICC_LIMIT          RW      0xFFFF      [15:0] current limit, current LSB
0x074     ICC_HYST           RW      0           [15:0] hysteresis, current LSB
0x078     ICC_STEP           RW      0           [12:0] demand step per update (0 to 4096)
0x080+4s  OFFSET[s]          RW      0           [7:0] calibration offset, s8, read back
                                                 sign-extended from bit 7
0x0C0+4c  CLUSTER[c]         RW      0           [7:0] MASK, sensors of cluster c,
                                                 [24:16] FLOOR (0 to 256)
========  =================  ======  ==========  ================================================

The power, current and demand formats are those of the DPC Block
Specification, section 3.

3.2 Status, causes and interrupt
--------------------------------

The status and cause registers are listed below.

========  =================  ======  ==========  ================================================
Offset    Name               Access  Reset       Fields
========  =================  ======  ==========  ================================================
0x008     STATUS             RO      0           [1:0] STATE (OFF 0, ON 1, DRAIN 2),
                                                 [2] ALERT, synchronized alert input,
                                                 [3] TLM_STALE, [15:8] SNS_STALE per sensor
0x00C     CAUSE              W1C     0           [7:0] SNS_STALE per sensor, [8] SEV3,
                                                 [9] TLM_STALE, [10] OVERRUN, [11] PL1,
                                                 [12] PL2, [13] ICC, [14] ALERT
0x010     IRQ_EN             RW      0           [14:0] enable per cause, bit order of CAUSE
========  =================  ======  ==========  ================================================

The events that latch each cause are given in the DPC Block Specification,
section 8. A cause stays set until a write with a one in its bit clears it,
at the edge at which the write takes effect. At each edge ``o_irq`` is
loaded with the OR of the causes whose IRQ_EN bit is set, as held in the
cycle before that edge. A cause latched at edge k therefore raises ``o_irq``
at edge k + 1, and a clear or an IRQ_EN write that takes effect at edge k
changes ``o_irq`` at edge k + 1.

3.3 Telemetry and counters
--------------------------

The read-only telemetry registers are listed below. They read zero after
reset, except for the MIN field of SNS_STAT, which reads 511.

========  =================  ======  ================================================
Offset    Name               Access  Fields
========  =================  ======  ================================================
0x100     UPDATES            RO      [15:0] committed strobe updates, modulo 2^16
0x104     POWER              RO      [20:0] power of the last strobe update
0x108     AVG_SHORT          RO      [20:0] short average, power LSB
0x10C     AVG_LONG           RO      [20:0] long average, power LSB
0x110     PEAK_CURR          WC      [15:0] largest current since the last clear
0x114     CAP_DEMAND         RO      [12:0] cap demand D, cluster-levels
0x118     PL1_DEMAND         RO      [12:0] PL1 demand
0x11C     PL2_DEMAND         RO      [12:0] PL2 demand
0x120     ICC_DEMAND         RO      [12:0] current-limiter demand
0x124     DMAX               RO      [12:0] largest demand of the adopted class map
0x128     OVERRUNS           RO      [15:0] overruns, saturating
0x12C     TLM_LAST           RO      [15:0] V, [31:16] I of the last strobe
0x130     INTERVAL           RO      [15:0] interval of the last strobe, cycles
0x138     ENERGY_LO          RO      Energy bits [31:0]. The read takes a snapshot
                                     of bits [63:32]
0x13C     ENERGY_HI          RO      Energy bits [63:32] from the snapshot
0x140+4s  SNS_STAT[s]        RC      [15:0] MIN, lowest corrected code, s10
                                     sign-extended, [31:16] EVENTS, saturating
0x180+4c  LEVEL[c]           RO      [8:0] applied level of cluster c
0x200+8c  BLOCKED_LO[c]      RO      Blocked cycles of cluster c, bits [31:0].
                                     The read takes a snapshot of bits [63:32]
0x204+8c  BLOCKED_HI[c]      RO      Blocked cycles, bits [63:32] from the snapshot
========  =================  ======  ================================================

A MIN of 511 means that no valid sample has arrived since the last read or
reset.

4 Side Effects
==============

A read or write that gets SLVERR or DECERR has no side effect. The others
act at the edge at which the access takes effect, as below.

* A read of SNS_STAT[s] returns MIN and EVENTS of sensor s, then sets MIN to
  511 and EVENTS to 0.
* A read of ENERGY_LO returns the low word and copies the high word, from the
  same cycle, into the energy snapshot. A read of ENERGY_HI returns the
  snapshot and leaves it unchanged.
* Each cluster has a separate snapshot, which a read of BLOCKED_LO[c] loads
  and BLOCKED_HI[c] returns in the same way.
* A write of any value to PEAK_CURR, with any byte strobes, clears it to 0
  and gets OKAY.
* A write to CAUSE clears the causes whose bits are one in the bytes whose
  strobes are set.

The snapshots reset to 0. A low word read followed by a high word read, with
no other read of the same low word between them, gives one consistent 64-bit
value.

5 Access Conflicts
==================

Requests that meet on one register or resource have the outcomes below.

=====================================================  ===================================================
Requests                                               Outcome
=====================================================  ===================================================
Read and write of one register in flight together      Order is free. When both reach the register file
                                                       in one cycle, the read returns the old value
Hardware sets a cause in the cycle a CAUSE write       The cause stays set, and ``o_irq`` stays high if
clears it                                              it is enabled
SNS_STAT[s] read that takes effect at the edge at      The read returns the values before the sample. The
which a valid sample of sensor s updates its           sample is counted after the clear, so MIN holds
statistics                                             its corrected code and EVENTS is 1 if it is an
                                                       event, else 0
PEAK_CURR write at the edge at which a strobe          The clear acts first, so PEAK_CURR holds the
updates the peak                                       current of that strobe
ENERGY_LO read that takes effect at the commit edge    The low word and the snapshot both hold the energy
of an update                                           before the commit
BLOCKED_LO[c] read that takes effect at an edge at     The low word and the snapshot both hold the count
which the count increments, across a carry too         before the increment
ENERGY_HI or BLOCKED_HI[c] read with no earlier low    Returns the snapshot of the last low word read,
word read                                              or 0 after reset
Configuration write while an update sequence runs      The update keeps its operand copy. The new value
                                                       is used from the next update
=====================================================  ===================================================

6 Reset
=======

The block has one clock domain, so a reset always resets the whole block.
Every register of the block is reset on the first clock edge at which
``i_rst_n`` is low. If ``i_rst_n`` is first sampled high at edge r, the
internal reset is released in cycle r + 2.

Reset alone fails open at once. A chip whose DPC is held in reset runs as if
it had none. The ports behave as below while ``i_rst_n`` is low and until the
internal reset is released.

* The issue enables (``o_issue_en``) are high, the levels (``o_level``) are 0
  and ``o_irq`` is low from the first edge at which ``i_rst_n`` is low.
* The AXI ready and valid outputs are low from the cycle in which ``i_rst_n``
  falls, so no transfer is accepted. A pending read or write response is
  lost, and the master must not expect it.
* Sensor samples, telemetry strobes and the alert are ignored.

After reset the registers hold the values of section 3, the causes are clear,
the throttle is in OFF and the cycle count since the last strobe is 0. An AXI
request, sensor sample or telemetry strobe present in cycle r + 2 is taken at
edge r + 2. A write accepted then takes effect as usual, and a read returns
the reset values. An alert that is high through the release passes the
synchronizer after it and latches the ALERT cause as a rise.

7 Software Header
=================

The register offsets, fields and ranges are also given as C macros in the
register header of the block, ``sw/mrm_dpc_regs.h``.
