Kintore-PCU interface specification
===================================

Kintore-PCU is a single synchronous block on one clock, ``clk``, with one
synchronous active-low reset, ``rst_n``. Everything that is seen at its ports
and registers is specified here, fully enough to verify the block from this
document alone. The microarchitecture that meets it is described in the design
notes.

The block has two shipped builds, set by three parameters.

========  ===========  ============  =============  ===============  ================
Build     NUM_CORES    NUM_PLANES    NUM_SENSORS    cores per plane  sensors per zone
========  ===========  ============  =============  ===============  ================
large     128          8             64             16               8
small     16           2             8              8                4
========  ===========  ============  =============  ===============  ================

Core ``c`` belongs to plane ``c / (NUM_CORES / NUM_PLANES)``. Thermal zone
``z`` is plane ``z`` and holds sensors ``z * SPZ`` to ``z * SPZ + SPZ - 1``,
where SPZ is the number of sensors per zone.

Conventions
-----------

* A vector port that carries one field per core, plane or sensor holds item
  ``i`` at bits ``[i*W +: W]``.
* Temperatures are unsigned 10-bit codes in quarter degrees Celsius (code 400
  is 100 C).
* Ratios are 8-bit frequency ratio codes. Ratio 255 (``RATIO_MAX``) is the
  value of a cap that is not in force. Duties are 6-bit values from 0 to 32, in
  units of 1/32. Values of 33 to 63 act as 32.
* A latency of N cycles means that the output shows its new value after the
  N-th rising edge of ``clk``, counting as edge 1 the first rising edge after
  the input changes (for an asynchronous input) or the edge at which the
  input's driving register changes (for a synchronous input).

Ports
-----

All outputs are driven from registers unless the table says otherwise.

======================  =====  ===================  ==============  ===========================================
Port                    Dir    Width                Timing          Reset value and meaning
======================  =====  ===================  ==============  ===========================================
clk                     in     1                    clock           controller clock, 425 MHz
rst_n                   in     1                    clk             synchronous reset, active low
s_apb_psel              in     1                    clk             APB4 select
s_apb_penable           in     1                    clk             APB4 enable
s_apb_pwrite            in     1                    clk             APB4 write
s_apb_paddr             in     16                   clk             byte address, bits [1:0] ignored
s_apb_pwdata            in     32                   clk             write data
s_apb_pstrb             in     4                    clk             byte strobes
s_apb_pprot             in     3                    clk             accepted and ignored
s_apb_prdata            out    32                   clk             0 while no read completes
s_apb_pready            out    1                    clk             0 while ``rst_n`` is low
s_apb_pslverr           out    1                    clk             0
irq                     out    1                    clk             0, level interrupt
prochot_n_i             in     1                    asynchronous    PROCHOT_N line as seen by the pad receiver
prochot_n_oe            out    1                    clk             0, 1 pulls PROCHOT_N low
pwrbrk_n_i              in     1                    asynchronous    platform power brake, active low
thermtrip_n             out    1                    clk             1, 0 once a thermal trip has latched
m_vr_vid                out    NUM_PLANES*8         clk             boot VID (0x40) per plane
m_vr_req                out    NUM_PLANES           clk             0
m_vr_ack                in     NUM_PLANES           asynchronous    regulator settled
vrhot_n_i               in     NUM_PLANES           asynchronous    regulator hot, active low
vr_imon                 in     NUM_PLANES*10        asynchronous    regulator output current, bundled with
                                                                    ``vr_imon_toggle``
vr_imon_toggle          in     NUM_PLANES           asynchronous    new current code on every change
sensor_code             in     NUM_SENSORS*10       asynchronous    bundled with ``sensor_toggle``
sensor_toggle           in     NUM_SENSORS          asynchronous    new code on every change
droop_margin            in     NUM_CORES*6          clk             droop detector margin, lower is deeper
activity                in     NUM_CORES*16         clk             four 4-bit event increments per core
m_clk_ratio             out    NUM_CORES*8          clk             boot ratio (8) per core
m_clk_ack               in     NUM_CORES            clk             generator runs at the presented ratio
core_clk_en             out    NUM_CORES            clk             1
core_skip               out    NUM_CORES            clk             0
======================  =====  ===================  ==============  ===========================================

Core ``c``'s activity field is ``activity[16*c +: 16]``, holding class ``k``
(0 to 3) at bits ``[4*k +: 4]``.

Interface contracts
-------------------

The testbench models of the parts outside the block must honour these
contracts, and the block meets its bounds only under them.

Sensor channel
   The sensor changes ``sensor_code`` first, then changes
   ``sensor_toggle``, and holds the code for at least 6 ``clk`` cycles after
   the toggle. Toggles closer than 8 cycles apart are outside the contract.
   The PCU synchronizes the toggle and captures the code on the synchronized
   edge.

Droop detector
   ``droop_margin`` is produced on ``clk`` by the detector and needs no
   synchronizer.

Clock generator
   ``m_clk_ratio`` is a level and may change in any cycle. ``m_clk_ack`` is a
   level, high while the generator runs at the presented ratio. The generator
   drops it no later than the cycle after the ratio changes. The PCU ignores
   ``m_clk_ack`` for two cycles after each change of ``m_clk_ratio`` and for
   two cycles after reset, so an acknowledge of an older ratio is never taken
   for the newer one. ``core_clk_en`` low stops the core's clock.
   ``core_skip`` high asks the generator to swallow clock pulses.

Regulator
   Four-phase handshake per plane. The PCU holds ``m_vr_vid`` and raises
   ``m_vr_req``. The regulator raises ``m_vr_ack`` once its output has settled
   at the VID. The PCU then drops ``m_vr_req``, and the regulator drops
   ``m_vr_ack``. ``m_vr_vid`` is stable while ``m_vr_req`` is high. The PCU
   starts a request only from idle and only after it has seen the
   synchronized acknowledge low. The acknowledge synchronizer resets to 1, so
   after reset only a low level sampled from the pin permits the first
   request. The regulator is not reset with the PCU and may hold any VID, and
   a high acknowledge, when ``rst_n`` rises. Each phase has the timeout
   ``DVFS_TIMEOUT``, and so has a wait for the acknowledge to fall before a
   request.

Regulator current telemetry
   Each plane's regulator reports its output current as an unsigned 10-bit
   code on ``vr_imon``, in the regulator's own units, and every current
   limit of the PCU is programmed in the same units. The bundling is that of
   the sensor channel: the regulator changes the code first, then changes
   ``vr_imon_toggle``, and holds the code for at least 6 ``clk`` cycles
   after the toggle, with toggles at least 8 cycles apart. The regulator
   reports at its own period, which may lie anywhere from 64 to 1,024
   ``clk`` cycles and runs at a phase asynchronous to ``clk``. A code may
   give the current of any instant since the previous report, or its mean
   over any part of that interval, and the PCU relies on nothing else about
   its timing. The stale limit must exceed that period: with P the longest time between two
   toggles of a plane, rounded up to whole cycles, ``ICC_STALE`` must be at
   least ``ceil(P / TICK_CYCLES) + 1`` ticks (``TICK_CYCLES`` of 0 taken as
   1), or a plane that reports on time can be seen stale (Current limiter,
   Capture and validity).

PROCHOT_N
   PROCHOT_N is an open-drain line with a pull-up, shared with other
   sockets. ``prochot_n_oe`` high pulls it low. The pad receiver gives the
   line's level on ``prochot_n_i``, including this chip's own drive.

Registers
---------

The register unit is an APB4 slave with a 16-bit byte address and 32-bit data.
Register accesses complete with zero wait states (``pready`` high in the
first access cycle). A read returns the value that the register holds in the
setup cycle, so a live field that changes at the end of the setup cycle
shows its earlier value. Accesses to the residency and event-log windows may
insert wait states.

Access types
~~~~~~~~~~~~

====  =========================================================================
Type  Meaning
====  =========================================================================
RO    read-only; a write answers ``pslverr`` and changes nothing
RW    read and write; reads return the last value written
RWS   shadowed read and write; reads return the shadow, and the active copy
      that the logic uses is loaded at commit
W1C   sticky status; hardware sets a bit, writing 1 clears it
W1S   writing 1 sets a bit, writing 0 has no effect
====  =========================================================================

``pstrb`` is honoured on every writable register: a byte whose strobe is low
keeps its value, and for W1C and W1S registers its bits are written as 0.
Bits not defined in a register read as 0 and ignore writes. Every defined field
holds exactly the bits written, except ``PWR_CTRL.SHORT_SHIFT`` and
``ICC_CTRL.SHIFT``, which are clamped on the write (see the field rules). The notes below give how the
logic treats values outside every other field's range.

``pslverr`` is raised, and the access changes nothing, for an address that
maps to no register (including per-core, per-sensor and per-plane registers
beyond the build's count), a write to an RO register or window, and a write to
a register of a locked group. A read never changes state, except that reading
``USEC_LO`` latches ``USEC_HI`` and reading a residency low word latches its
high word.

Commit
~~~~~~

Every RWS register has a shadow copy, written by APB, and an active copy, used
by the logic. Writing 1 to ``COMMIT.PENDING`` requests a commit. At the first
``interval`` boundary after the request, every active copy is loaded from its
shadow in the same cycle, ``PENDING`` clears and ``STATUS.COMMIT_DONE`` is set.
Nothing else changes an active copy. Reset loads shadow and active copies
with the reset values below.

The ``interval`` boundary is the cycle in which the interval counter reaches
its limit, and a commit loads the active copies at the end of that cycle.

Lock groups
~~~~~~~~~~~

``LOCK`` holds one bit per group. A bit is set by writing 1 and clears only on
reset. Once a group's bit is set, a write to any RWS register of that group
answers ``pslverr`` and changes nothing. Status, interrupt enable, commit and
lock registers belong to no group.

=====  ============  ==========================================================
Bit    Group         Registers
=====  ============  ==========================================================
0      timebase      TIMEBASE
1      pin           PIN_CTRL, PROCHOT_FILTER, VRHOT_FILTER, PROCHOT_SETTLE,
                     BRAKE_CTRL, BRAKE_FILTER, BRAKE_CAP, BRAKE_RAMP
2      sensor        THERM_CTRL, THERM_T0, THERM_T1, THERM_TRIP, SENSOR_RANGE,
                     SENSOR_STALE, SENSOR_TRIM
3      droop         DROOP_CTRL, DROOP_CAP, DROOP_EN
4      resolver      CAP_PROCHOT, CAP_VRHOT, CAP_THERMAL, RESOLVE_CTRL,
                     DUTY_CTRL, CAP_CURRENT, SW_CAP
5      power         PWR_WEIGHT, PWR_CTRL, LEAK_GRID, PL_SUSTAINED, PL_BURST,
                     TEMP_TARGET, GAIN_*, LOOP_MARGIN, LEAK_TABLE, CORE_ALLOC,
                     ICC_CTRL, ICC_PEAK, ICC_SUSTAINED, ICC_STALE, ICC_LOOP
6      DVFS          VF_POINT, DVFS_HOLD, DVFS_TIMEOUT
7      telemetry     TELEM_CTRL
=====  ============  ==========================================================

Register map
~~~~~~~~~~~~

Addresses are byte offsets. ``n`` is a core, ``s`` a sensor, ``z`` a zone or
plane, ``i`` a table index.

==================  ================  ======  ====  =====================================
Offset              Name              Type    Lock  Fields (reset value)
==================  ================  ======  ====  =====================================
0x0000              ID                RO      .     [31:0] 0x4B50_0003
0x0004              BUILD             RO      .     [15:0] NUM_CORES, [23:16] NUM_PLANES,
                                                    [31:24] NUM_SENSORS
0x0008              COMMIT            W1S     .     [0] PENDING (0)
0x000C              LOCK              W1S     .     [7:0] group lock bits (0)
0x0010              STATUS            W1C     .     [19:0] status bits, below (0)
0x0014              IRQ_EN            RW      .     [19:0] interrupt enables (0)
0x0018              TIMEBASE          RWS     0     [9:0] TICK_CYCLES (425),
                                                    [25:16] INTERVAL_TICKS (1)
0x0020              USEC_LO           RO      .     [31:0] microsecond count, low
0x0024              USEC_HI           RO      .     [31:0] high word latched by USEC_LO read
0x0028              HW_STATE          RO      .     [0] THERMTRIP, [1] THERM_HOT,
                                                    [2] PROCHOT_EXT, [3] PROCHOT_DRIVE,
                                                    [4] PROCHOT_BLANK, [5] BRAKE,
                                                    [6] BRAKE_RAMP, [15:8] ZONE_WARM,
                                                    [23:16] VRHOT, [31:24] ICC_PEAK
0x0100              PIN_CTRL          RWS     1     [0] PROCHOT_IN_EN (1),
                                                    [1] PROCHOT_OUT_EN (0),
                                                    [2] PROCHOT_FORCE (0),
                                                    [15:8] VRHOT_EN per plane (all 1)
0x0104              PROCHOT_FILTER    RWS     1     [15:0] ASSERT_WIDTH (4),
                                                    [31:16] DEASSERT_WIDTH (4)
0x0108              VRHOT_FILTER      RWS     1     [15:0] ASSERT_WIDTH (4),
                                                    [31:16] DEASSERT_WIDTH (4)
0x010C              PROCHOT_SETTLE    RWS     1     [15:0] SETTLE cycles (64)
0x0110              BRAKE_CTRL        RWS     1     [0] EN (1)
0x0114              BRAKE_FILTER      RWS     1     [15:0] ASSERT_WIDTH (4),
                                                    [31:16] DEASSERT_WIDTH (4)
0x0118              BRAKE_CAP         RWS     1     [7:0] RATIO (8), [13:8] DUTY (16)
0x011C              BRAKE_RAMP        RWS     1     [9:0] PERIOD ticks (10),
                                                    [23:16] STEP ratio units (8),
                                                    [29:24] DUTY_STEP (2)
0x0200              THERM_CTRL        RWS     2     [0] TRIP_EN (1), [1] LOSS_TRIP_EN (0)
0x0204              THERM_T0          RWS     2     [9:0] T0 (380), [25:16] H0 (8)
0x0208              THERM_T1          RWS     2     [9:0] T1 (400), [25:16] H1 (8)
0x020C              THERM_TRIP        RWS     2     [9:0] TRIP (460)
0x0210              SENSOR_RANGE      RWS     2     [9:0] LOW (0), [25:16] HIGH (1023)
0x0214              SENSOR_STALE      RWS     2     [15:0] STALE_TICKS (1000)
0x0220, 0x0224      STALE_STS0..1     W1C     .     sensor s at word s/32, bit s%32 (0)
0x0228, 0x022C      LOW_STS0..1       W1C     .     as STALE_STS (0)
0x0230, 0x0234      HIGH_STS0..1      W1C     .     as STALE_STS (0)
0x0300 + 4s         SENSOR_TRIM[s]    RWS     2     [7:0] TRIM, signed (0)
0x0400 + 4s         SENSOR_VALUE[s]   RO      .     [9:0] trimmed code, [16] VALID,
                                                    [17] STALE, [18] LOW, [19] HIGH
0x0500 + 4z         ZONE_MAX[z]       RO      .     [9:0] zone maximum, [16] VALID
0x0520              CHIP_MAX          RO      .     [9:0] chip maximum, [16] VALID
0x0600              DROOP_CTRL        RWS     3     [5:0] LIGHT (0), [13:8] HEAVY (0),
                                                    [31:16] QUIET cycles (16)
0x0604              DROOP_CAP         RWS     3     [7:0] DROOP_RATIO (8)
0x0610 + 4w         DROOP_EN[w]       RWS     3     core 32w+b at bit b (1 for each
                                                    core), w below ceil(NUM_CORES/32)
0x0700              CAP_PROCHOT       RWS     4     [7:0] RATIO (8), [13:8] DUTY (16)
0x0704              CAP_VRHOT         RWS     4     [7:0] RATIO (8), [13:8] DUTY (16)
0x0708              CAP_THERMAL       RWS     4     [7:0] RATIO (8), [13:8] DUTY (32)
0x070C              RESOLVE_CTRL      RWS     4     [15:0] DWELL cycles (425),
                                                    [23:16] HYST ratio steps (1)
0x0710              DUTY_CTRL         RWS     4     [5:0] SLOT_CYCLES (1)
0x0714              CAP_CURRENT       RWS     4     [7:0] RATIO (8), [13:8] DUTY (16)
0x0800 + 4i         VF_POINT[i]       RWS     6     [7:0] VID (0x40), [15:8] RATIO (8),
                                                    i from 0 to 15
0x0840              DVFS_HOLD         RWS     6     [15:0] lowering hold in ticks (10)
0x0844              DVFS_TIMEOUT      RWS     6     [15:0] handshake timeout in ticks (100)
0x0880 + 4z         PLANE_STATE[z]    RO      .     [7:0] ACK_VID, [15:8] SAFE_VID,
                                                    [23:16] CEILING, [27:24] STATE,
                                                    [28] FAULT
0x0900              PWR_WEIGHT        RWS     5     class k weight at [8k+7:8k] (1 each)
0x0904              PWR_CTRL          RWS     5     [3:0] SHORT_SHIFT (4),
                                                    [11:8] LONG_SHIFT (8),
                                                    [18:16] LOOP_EN (0), [24] ALLOC_EN (0)
0x0908              LEAK_GRID         RWS     5     [9:0] TEMP_BASE (0), [13:10] TEMP_SHIFT
                                                    (7), [23:16] VID_BASE (0),
                                                    [27:24] VID_SHIFT (5)
0x0910              PL_SUSTAINED      RWS     5     [23:0] sustained limit (0xFFFFFF)
0x0914              PL_BURST          RWS     5     [23:0] burst limit (0xFFFFFF)
0x0918              TEMP_TARGET       RWS     5     [9:0] zone target (380)
0x0920              GAIN_SUSTAINED    RWS     5     [15:0] KP (0), [31:16] KI (0)
0x0924              GAIN_BURST        RWS     5     [15:0] KP (0), [31:16] KI (0)
0x0928              GAIN_TEMP         RWS     5     [15:0] KP (0), [31:16] KI (0)
0x092C              LOOP_MARGIN       RWS     5     [15:0] tracking margin (0)
0x0930              PWR_SHORT         RO      .     [23:0] short-window average
0x0934              PWR_LONG          RO      .     [23:0] long-window average
0x0938              CHIP_BUDGET       RO      .     [31:0] chip budget
0x0A00 + 4i         LEAK_TABLE[i]     RWS     5     [15:0] leakage (0), i from 0 to 63
0x0B00              TELEM_CTRL        RWS     7     [0] RESIDENCY_EN (1), [1] LOG_EN (1)
0x0B04              LOG_STATUS        RO      .     event-log pointers
0x0B08              LOG_DROPPED       RO      .     [15:0] dropped-event count
0x0C00              ICC_CTRL          RWS     5     [7:0] EN per plane (0),
                                                    [11:8] SHIFT (4), [16] LOOP_EN (0)
0x0C04              ICC_PEAK          RWS     5     [9:0] LIMIT (1023), [25:16] HYST (16)
0x0C08              ICC_SUSTAINED     RWS     5     [9:0] sustained limit (1023)
0x0C0C              ICC_STALE         RWS     5     [15:0] STALE ticks (8)
0x0C10              GAIN_CURRENT      RWS     5     [15:0] KP (0), [31:16] KI (0)
0x0C14              ICC_LOOP          RWS     5     [7:0] BACKOFF ratio units (8)
0x0C40 + 4z         ICC_STATE[z]      RO      .     [9:0] SAMPLE, [10] VALID, [11] PEAK,
                                                    [12] STALE, [23:14] AVERAGE,
                                                    [31:24] CAP
0x1000 + 4n         SW_CAP[n]         RWS     4     [7:0] RATIO (255), [13:8] DUTY (32)
0x1200 + 4n         CORE_ALLOC[n]     RWS     5     [7:0] MIN (0), [15:8] MAX (255),
                                                    [23:16] WEIGHT (1), [25:24] CLASS (0)
0x4000 - 0x7FFF     RESIDENCY         RO      .     window, core n slot k at
                                                    0x4000 + 128n + 8k (low), +4 (high)
0x8000 - 0x83FF     EVENT_LOG         RO      .     window, entry e at 0x8000 + 16e
==================  ================  ======  ====  =====================================

The reset value of ``PIN_CTRL.VRHOT_EN`` has a 1 for every plane of the
build. Its bits above the build's plane count, the ``ICC_CTRL.EN`` bits
above it, and the ``DROOP_EN`` bits of cores beyond the build's count, are
not defined: they read 0 and ignore writes. The ``HW_STATE`` bits of
``VRHOT``, ``ZONE_WARM`` and ``ICC_PEAK`` above the build's plane count read
0. Both words of ``STALE_STS``, ``LOW_STS`` and ``HIGH_STS`` exist in both
builds. Bits of sensors beyond the build's count read 0 and ignore writes.
``HW_STATE``, ``SENSOR_VALUE``, ``ZONE_MAX``, ``CHIP_MAX``,
``PLANE_STATE`` and ``ICC_STATE`` show live hardware state and have no reset
value of their own.
``HW_STATE.PROCHOT_EXT`` is the external PROCHOT state as the resolver sees it
(held asserted while driving and blanking), ``HW_STATE.VRHOT`` bit z is
plane z's filtered VRHOT_N state gated by its ``PIN_CTRL.VRHOT_EN`` bit, as
the resolver sees it, and ``PROCHOT_DRIVE`` is ``prochot_n_oe``.
``SENSOR_VALUE`` of a stale sensor keeps its last trimmed
code, and that of a sensor above ``HIGH`` reads 1023.

Status bits
~~~~~~~~~~~

``irq`` is high while any bit of ``STATUS & IRQ_EN`` is set. It is
registered, so it follows a change of either register one cycle later.

The last column gives the first cycle in which a read returns the bit
set. A register field or port there stands for the first cycle in which it
shows the change that sets the bit, a report cycle is the first in which
``CHIP_BUDGET`` shows a reported budget (Control loops), and a drop cycle is
one in which a source fires while its pending bit is set (Telemetry).

===  =================  ==============================================  =================================
Bit  Name               Set when                                        Reads set from
===  =================  ==============================================  =================================
0    COMMIT_DONE        a commit loaded the active registers            commit cycle + 1
1    PROCHOT_EXT        ``HW_STATE.PROCHOT_EXT`` sets, which includes   ``HW_STATE.PROCHOT_EXT`` + 1
                        the start of the chip's own drive in the input
                        modes and a mode commit while the line is
                        asserted, but not an assertion inside the
                        drive or blanking window
2    VRHOT              a bit of ``HW_STATE.VRHOT`` sets: a plane's     ``HW_STATE.VRHOT`` + 1
                        filtered VRHOT_N state asserts with its
                        ``VRHOT_EN`` bit set, or a commit sets that
                        bit while the state is asserted
3    ZONE_WARM          any zone crosses threshold 0                    ``HW_STATE.ZONE_WARM`` + 1
4    THERM_HOT          the chip crosses threshold 1                    ``HW_STATE.THERM_HOT`` + 1
5    THERMTRIP          the thermal trip latches                        ``HW_STATE.THERMTRIP`` + 1, with
                                                                        ``thermtrip_n`` low
6    SENSOR_STALE       any sensor becomes stale                        ``SENSOR_VALUE.STALE`` + 1
7    SENSOR_LOW         any sensor reads below range                    ``SENSOR_VALUE.LOW`` + 1
8    SENSOR_HIGH        any sensor reads above range                    ``SENSOR_VALUE.HIGH`` + 1
9    DROOP_HEAVY        any core enters a heavy droop                   edge 3 (Droop response)
10   POWER_FLOOR        a loop sits at the floor budget and still asks  report cycle + 1
                        for less
11   ALLOC_OVERRUN      a reported chip budget that differs from that   report cycle + 2
                        of the allocator run in progress, or a report
                        in whose cycle a plane's current cap differs
                        from the one that the run read, came before
                        the run's last cycle (Budget allocation)
12   VR_TIMEOUT         a regulator handshake phase, or a wait for a    ``PLANE_STATE.FAULT`` + 1
                        low acknowledge, timed out
13   VF_REJECT          a committed V-F table was not monotone and      commit cycle + 3
                        was refused
14   EVENT_DROP         an event was dropped from the event log         drop cycle + 2; ``LOG_DROPPED``
                                                                        counts the drop from drop cycle
                                                                        + 4
15   PROCHOT_DRIVE      this chip started to drive PROCHOT_N            ``prochot_n_oe`` + 1
16   BRAKE              the filtered PWRBRK_N state asserts, whatever   ``HW_STATE.BRAKE`` + 1
                        ``BRAKE_CTRL.EN`` holds
17   ICC_PEAK           any plane's current peak state sets, whatever   ``HW_STATE.ICC_PEAK`` + 1
                        ``ICC_CTRL.EN`` holds
18   ICC_STALE          any plane's current telemetry becomes stale,    ``ICC_STATE.STALE`` + 1
                        whatever ``ICC_CTRL.EN`` holds
19   ICC_FLOOR          a current loop's run that applies the loop's    tick of the run + RL + 2
                        formulas has an unclamped output below R0
                        (Current limiter, Sustained loop)
===  =================  ==============================================  =================================

The per-sensor registers ``STALE_STS``, ``LOW_STS`` and ``HIGH_STS`` are set
in the same cycle as the summary bit.

Field rules
~~~~~~~~~~~

* ``TICK_CYCLES``: a tick strobe every ``TICK_CYCLES`` cycles; 0 and 1 give a
  tick every cycle. ``INTERVAL_TICKS``: an interval strobe every
  ``INTERVAL_TICKS`` ticks, 0 acting as 1. The specified range is 1 to 1,000.
* Timebase phase: the cycle counter is 0 in the first cycle with ``rst_n``
  high. Tick is high in the cycle in which the counter is at or above
  ``TICK_CYCLES - 1``, and the counter returns to 0 in the next cycle, so the
  first tick comes in cycle ``TICK_CYCLES - 1``. The tick counter counts ticks
  in the same way, and ``interval`` is high with the tick at which it is at or
  above ``INTERVAL_TICKS - 1``. The microsecond counter adds one at every
  tick.
* Filter widths: 0 acts as 1. ``SETTLE`` of 0 gives no blanking window.
* ``DWELL`` of 0 acts as 1. ``SLOT_CYCLES`` of 0 acts as 1, and above 32 acts
  as 32.
* ``STALE_TICKS`` of 0 disables the stale check.
* ``SHORT_SHIFT`` accepts 4 to 7, the windows of the burst limit. A write
  whose byte 0 strobe is high stores 4 for a written value below 4 and 7 for
  one above 7, in the shadow copy, and reads return the stored value. The
  active copy therefore never holds a value outside the range.
* Every count that meets a programmed limit compares with greater-or-equal and
  saturates. A commit that lowers a limit applies to the count in progress, so
  the event fires in the next cycle.
* ``DVFS_HOLD`` is one exception. The hold counts ticks and is judged only at
  a tick, on the need sampled at that tick, and a commit comes at an interval
  boundary, which is itself a tick. The tick of the commit is judged with the
  old hold. A lowered hold is met at the first later tick at which the count,
  that tick included, reaches it, so a commit that lowers ``DVFS_HOLD`` below
  the ticks already counted starts the lowering at the first tick after the
  commit, and the lowering latencies of Voltage sequencing count from that
  tick.
* ``BRAKE_RAMP.PERIOD`` is the other. The ramp's count is also judged only
  at a tick, and the tick of a commit with the old period. A commit that
  lowers ``PERIOD`` to the count or below therefore gives a period boundary
  at the first tick after the commit, if the ramp gate is open there
  (Power brake, Release ramp).
* ``ICC_CTRL.SHIFT`` accepts 2 to 4, the windows for which the current
  loop is worked out (Current limiter, Settling of the sustained loop). It
  is clamped on the write as ``SHORT_SHIFT`` is: a write whose byte 1
  strobe is high stores 2 for a written value below 2 and 4 for one above
  4, and the active copy never holds a value outside the range.
* ``ICC_PEAK.LIMIT`` and ``HYST`` take any value. The release level is
  ``LIMIT - HYST``, saturating at 0, and the state clears only at a sample
  below it, so a ``HYST`` at or above ``LIMIT`` keeps the peak state set,
  once set, until a commit changes ``LIMIT`` or ``HYST``.
* ``ICC_STALE`` of 0 disables the current stale check. Any other value is
  a count of ticks, compared with greater-or-equal.
* ``ICC_SUSTAINED``, ``KP``, ``KI`` and ``BACKOFF`` take any value. A ``KP``
  and ``KI`` of 0 leave the loop's output at its integrator, which only the
  peak back-off then moves, and with a ``BACKOFF`` of 0 the back-off
  limits the integrator and the output to the plane's highest applied
  ratio.
* ``CAP_CURRENT.DUTY`` above 32 acts as 32, as for every duty cap.

Requests that meet
~~~~~~~~~~~~~~~~~~

======================================================  ==============================================
Case                                                    Outcome
======================================================  ==============================================
APB write to an RWS register in the commit cycle        the write lands in the shadow; this commit
                                                        loads the value the shadow held before it,
                                                        and the next commit loads the new value
COMMIT write in the commit cycle                        ``PENDING`` stays set, and the next
                                                        boundary commits again
W1C write and a hardware set of one bit in one cycle    the bit stays set
LOCK write                                              takes effect for the next transfer; the
                                                        LOCK write itself is never refused
Write to a locked group                                 ``pslverr``, nothing changes
USEC_LO read in a cycle in which the counter carries    low and latched high words are one value
Residency low-word read while the counter changes       low and latched high words are one value,
                                                        exact at the read cycle, never lower than
                                                        an earlier read
Two sources capping one core                            the lowest cap wins; equal caps are both
                                                        recorded as causes
Commit in the cycle of a budget report                  the commit's allocator run starts in the
                                                        next cycle, with the new ``ALLOC_EN`` and
                                                        configuration; a commit that clears
                                                        ``ALLOC_EN`` starts none
Commit during an allocator run                          the run is discarded, and the next report
                                                        starts one (Budget allocation)
Budget report during an allocator run                   a changed budget, or a plane's current cap
                                                        changed since the run read it, waits for the
                                                        run's end and sets ``ALLOC_OVERRUN``
======================================================  ==============================================

Reset
-----

``rst_n`` is synchronous and resets the whole block, because the block has a
single clock domain. While ``rst_n`` is low, ``s_apb_pready`` is low and no APB
transfer is accepted. A transfer in its access phase when ``rst_n`` falls is
dropped and has no effect. The first cycle after ``rst_n`` rises can start a
transfer, and it completes as usual. Reset ends at the first rising edge of
``clk`` with ``rst_n`` high.

Reset gives: every register at its reset value, ``COMMIT.PENDING`` and
``LOCK`` clear, ``STATUS`` clear, the timebase and microsecond counter at 0,
``m_clk_ratio`` at the boot ratio 8, ``core_clk_en`` high, ``core_skip`` low,
``prochot_n_oe`` low, ``thermtrip_n`` high, ``m_vr_req`` low with
``m_vr_vid`` at the boot VID 0x40, every sensor and every plane's current telemetry invalid until its first
sample, the deglitch filters released, and the release-blanking window
started (see below). The boot ratio is safe at the regulator's lowest VID.

Throttle behaviour
------------------

Sources and caps
~~~~~~~~~~~~~~~~

Each active source gives a ratio cap and some a duty cap. A core's target
ratio is the minimum of every active ratio cap, and its target duty the minimum
of every active duty cap (32 when none is active).

==========  =============================================  =====================  ==================  ======
Source      Active when                                    Ratio cap              Duty cap            Scope
==========  =============================================  =====================  ==================  ======
droop       core's margin below HEAVY                      DROOP_RATIO            none                core
PROCHOT     filtered external PROCHOT_N state asserted     CAP_PROCHOT.RATIO      CAP_PROCHOT.DUTY    chip
VRHOT       plane's filtered VRHOT_N state asserted and    CAP_VRHOT.RATIO        CAP_VRHOT.DUTY      plane
            VRHOT_EN set
thermal     zone warm (threshold 0) or chip hot            CAP_THERMAL.RATIO      CAP_THERMAL.DUTY    zone or
            (threshold 1)                                                                             chip
power       allocator output below 255                     allocated ratio        none                core
software    always                                         SW_CAP[n].RATIO        SW_CAP[n].DUTY      core
THERMTRIP   thermal trip latched                           accepted point 0       0                   chip
brake       brake in force or ramping (Power brake)        present ratio cap P    present duty cap Q  chip
current     plane's ``EN`` set and its peak state set or   CAP_CURRENT.RATIO      CAP_CURRENT.DUTY    plane
peak        its telemetry stale (Current limiter)
current     plane's loop output u below R15 (Current       u                      none                plane
            limiter)
ceiling     always                                         plane ceiling          none                plane
==========  =============================================  =====================  ==================  ======

The ceiling comes from the V-F table that the DVFS sequencer accepted (see
Voltage sequencing). The reset table supports only the boot ratio, so every
core stays at ratio 8 until software commits a table with higher points.

Raise rule
~~~~~~~~~~

Each core keeps a desired ratio D and a desired duty DD. The applied ratio on
``m_clk_ratio`` is A = min(D, ceiling), and the duty modulator is driven by DD.
Let T be the target ratio, computed without the ceiling, and H the hysteresis
``RESOLVE_CTRL.HYST``.

* When T is below D, D takes T in that cycle and any dwell in progress is
  dropped.
* When T is above D, and either at least D + H or 255 (no cap), the cycle
  counts towards the dwell.
  When T has counted for ``DWELL`` consecutive cycles, D takes the lowest T
  seen during those cycles.
* Any other cycle (T equal to D, or above D by less than H) restarts the
  dwell.

A target that moves while it stays above D + H therefore does not restart the
dwell, so a power cap that changes every tick cannot hold a core below it.
The duty follows the same rule with its own dwell count and no hysteresis. A
follows the ceiling at once in both directions, and a raise of the ceiling
never lifts A above D.

The clock generator's acknowledge is ignored for two cycles after each change
of ``m_clk_ratio``. A core is settled when ``m_clk_ack`` is high outside that
window.

Duty-cycle modulator
~~~~~~~~~~~~~~~~~~~~

A frame is 32 slots of ``SLOT_CYCLES`` (k) cycles, 32k cycles in all. With duty
d, slot s is enabled when the 5-bit reversal of s is below d, so exactly d
slots of every frame are enabled, spread through the frame. Core ``c``'s slot
counter starts at slot ``c mod 32`` after reset. ``core_clk_en`` is high in
every cycle of an enabled slot. A change of duty applies from the next cycle.
A change of ``SLOT_CYCLES`` applies to the slot in progress, with the
greater-or-equal rule.

Cause vector
~~~~~~~~~~~~

Each core has an 11-bit cause vector for telemetry, bit positions as in the
shared header: droop 0, PROCHOT 1, VRHOT 2, thermal 3, power 4, software 5,
THERMTRIP 6, ceiling 7, brake 8, current peak 9, current 10. A source's bit is set when it is active and
its ratio cap equals T with T below 255, or its duty cap equals the target duty
with that duty below 32. The droop bit is also set in every cycle in which
``core_skip`` is high. The ceiling bit is set when the ceiling is below D. A
core with no bit set is unthrottled, which includes a core whose D still waits out a
dwell below every cap. The cause vector is registered with ``m_clk_ratio``.

The per-plane need sent to the DVFS sequencer is the highest no-droop desired
ratio D' of the plane's cores, one cycle after D' in the small build and two in
the large build. D' is formed by the raise rule from the target without the
droop cap, so every other cap, both current caps included, lowers it. A
new ``DWELL`` or ``HYST`` applies from the second cycle after the commit.
After reset, D, D' and DD hold for two cycles while the first targets
pass stages 0 and 1. A core is settled at the earliest three cycles after its
ratio changes.

PROCHOT_N
~~~~~~~~~

``PIN_CTRL.PROCHOT_IN_EN`` and ``PROCHOT_OUT_EN`` select the mode: input-only
(1, 0), output-only (0, 1), bidirectional (1, 1), or off (0, 0).

* The drive request is ``therm_hot`` (chip above threshold 1) or
  ``PROCHOT_FORCE``, and ``prochot_n_oe`` is the request when
  ``PROCHOT_OUT_EN`` is set. The input never causes a drive.
* The external state is filtered with ``ASSERT_WIDTH`` and ``DEASSERT_WIDTH``.
  The filtered state flips after the synchronized line has differed from it for
  the width's number of consecutive cycles. A pulse one cycle shorter than the
  width is never seen, one of exactly the width is seen when it spans that
  many samples, and one cycle longer always is.
* While ``prochot_n_oe`` is high, and through a release-blanking window of
  ``SETTLE`` cycles that starts at every fall of ``prochot_n_oe`` and at reset,
  the external state is held asserted in the input modes, so the PROCHOT caps
  apply to this chip too. At the end of the window the filter state is loaded
  as asserted, and a release then takes ``DEASSERT_WIDTH``.
* The filter sees the line two cycles late through the synchronizer, so a
  line asserted in the last cycle of the window is still seen released in
  the first cycle after it, and with a ``DEASSERT_WIDTH`` of 1 the state
  releases before it asserts again.
* In output-only and off modes the external state is never asserted.
* Because reset starts the blanking window, the external state comes out of
  reset asserted in the input modes. The PROCHOT caps therefore apply for
  ``SETTLE`` plus ``DEASSERT_WIDTH`` cycles after reset, with no status bit,
  and end with a release once the line is seen high.
* A drive that starts again inside a window cancels it, and a new window
  starts at the next fall. With ``SETTLE`` of 0 the filter is still loaded as
  asserted at the fall, so a release takes the deassert width.
* The filter keeps tracking the line while the input is disabled.

VRHOT_N has the same filter per plane, with ``VRHOT_FILTER``, and no drive.

Power brake
~~~~~~~~~~~

The platform (a power supply or board controller) pulls ``pwrbrk_n_i`` low
when the socket must shed power at once, for example on a supply
over-current warning. The brake is a chip-scope throttle source that enters
the resolver beside PROCHOT, so it takes PROCHOT's path and latency. The PCU
only reads the pin, and the brake never drives ``prochot_n_oe`` or any other
output pin. Bits 15 to 0 of ``ID`` hold the revision, which the brake
raised to 2.

* The line passes its own two-flop synchronizer and a deglitch filter with
  ``BRAKE_FILTER.ASSERT_WIDTH`` and ``DEASSERT_WIDTH`` (1 to 65,535 cycles).
  The filter follows the PROCHOT_N rules for widths and pulses, with no
  drive and no blanking, and keeps tracking the line while ``EN`` is clear.
* ``HW_STATE.BRAKE`` is the filtered state. The brake is in force in every
  cycle in which the filtered state is asserted and ``BRAKE_CTRL.EN`` is
  set. ``EN`` is set at reset, with caps of the boot ratio and half duty,
  so a brake that comes before firmware has run throttles the cores.
* With ``EN`` set and a brake cap below the core's target, the bound from
  ``pwrbrk_n_i`` to every core is 2 + W + 6 cycles (Latency bounds),
  whatever the other registers hold. It holds during register writes, commits,
  DVFS transitions and allocator runs, none of which the path passes
  through.

Present caps
^^^^^^^^^^^^

The brake holds a present ratio cap P (0 to 255) and a present duty cap Q
(0 to 32). These are the caps of the brake source in Sources and caps. They
rest at 255 and 32, no cap, while the brake is idle, and only a ramp step
raises them.

* In every cycle in which the brake is in force, P takes the lower of itself
  and ``BRAKE_CAP.RATIO``, and Q the lower of itself and ``BRAKE_CAP.DUTY``
  (a value above 32 acts as 32). An assertion from idle therefore applies
  the programmed caps, an assertion during a ramp never raises a cap, and a
  commit during a brake can lower a cap at once but never raises one.
* While the ramp runs, a commit that loads a ``BRAKE_CAP`` field below its
  previous value sets that present cap to the lower of itself and the new
  value. A commit that keeps or raises the field leaves the present cap
  alone, so a commit made for other registers during a ramp does not brake
  the chip again.
* While the brake is idle, ``BRAKE_CAP`` acts only at the next assertion.
  A lowered field that would apply, with the brake not in force, in a cycle
  in which P and Q are 255 and 32 is dropped, whether the brake is idle
  then or becomes idle in that cycle because its caps were 255 and 32 when
  it stopped being in force. P and Q stay at 255 and 32, and the new field
  acts at the next assertion.
* A lowering that applies in the cycle of a step, the last step included,
  lowers the stepped cap, and the ramp goes on. While only one of P and Q
  is at its maximum, a lowered field of either cap still applies.

Release ramp
^^^^^^^^^^^^

When the brake stops being in force (the filtered state releases, or a
commit clears ``EN``), the caps stay where they are and a ramp raises them
to their maxima in steps.

* The ramp counts ticks from the first cycle in which the brake is no
  longer in force, a tick in that cycle included. The ramp gate (below) is
  judged at every tick of the ramp. A tick at which the gate is closed
  returns the count to 0, and a tick at which it is open adds one.
* A tick at which the gate is open and the count, that tick included,
  reaches ``BRAKE_RAMP.PERIOD`` (1 to 1,023, 0 acting as 1) is a period
  boundary, and the count returns to 0 there. A commit that lowers
  ``PERIOD`` acts as Field rules give.
* At a boundary, P rises by ``STEP`` and Q by ``DUTY_STEP``, a step of 0
  taken as 1, saturating at 255 and 32. The step uses the fields active in
  the boundary's cycle and changes P and Q at the end of that cycle.
* A step is therefore taken at the ``PERIOD``-th tick in a row with the gate
  open, counted from the previous step or the start of the ramp. Two steps
  are at least ``PERIOD`` ticks apart, and a step comes at least
  ``PERIOD`` - 1 ticks after the cycle in which the gate last opened.
* The brake becomes idle, and the ramp ends, at the end of the cycle in
  which P reaches 255 and Q reaches 32. A brake whose caps are 255 and 32
  when it stops being in force becomes idle at once.
* A cycle in which the brake is in force again ends the ramp and loads the
  caps as above, within the bound of an assertion. The next release starts
  a new ramp, with a new count, from the caps present then.
* A commit that clears ``EN`` during the ramp leaves it running, and the
  line cannot stop it while ``EN`` is clear. A commit that sets ``EN``
  while the filtered state is asserted puts the brake in force.
* ``HW_STATE.BRAKE_RAMP`` is set while the ramp runs. It rises at edge
  3 + W after the line rises (edge 2 after a commit that clears ``EN``) and
  falls at the end of the cycle of the last step, or at the end of the
  first cycle in which the brake is in force again. A ramp that ends in its
  first cycle never sets it.

A step reaches the cores through the raise rule. When it lifts a core's
target to D + ``HYST`` or more and the ceiling does not hold the core lower,
the new ratio shows on ``m_clk_ratio`` at edge ``DWELL + 2``, counting the
end of the boundary's cycle as edge 1, and the new duty drives
``core_clk_en`` from edge ``DWELL + 3``.

Ramp gate
^^^^^^^^^

The supply sees the applied ratio, not the cap. After a long brake the
planes have lowered their voltage, the ceiling rises one regulator
handshake at a time while D runs ahead of it, and a dwell lets D jump to
the lowest target it saw. An ungated ramp would reach the cores in a few
large steps, on every core at once, which is the load step that the ramp is
there to avoid. A step is therefore taken only once every core that the
step can lift has caught up with the previous one.

* Core n's catch-up bit of cycle c is set when all of these hold for
  ``m_clk_ratio`` of cycle c, the D and DD that it shows, and the targets T
  and TD behind those: T does not count towards a raise of D (T is at or below
  D, or above it by less than ``HYST`` and below 255), TD is at or below DD,
  and ``m_clk_ratio`` equals D or the plane's ceiling cannot rise.
* T is the core's target with every cap, the droop cap and P included, so it
  is never above P while the brake is active. ``HYST`` is the one with
  which the raise rule formed that D. The ceiling cannot rise when it is at or above
  the ratio of accepted point 15 or the plane is in its fault state, as in
  the hold rule.
* The two ratio terms (T does not count towards a raise of D, and
  ``m_clk_ratio`` equals D or the ceiling cannot rise) count as met while
  the core's own cap (Hold during throttle events) is below P and its
  event hold bit h of cycle c is clear. The own cap and P are taken from
  the caps that formed T of cycle c - 1. A step of P cannot lift such a
  core, whose target stays at its own cap, so the gate does not wait on
  the rises that its own limits give it: a current loop or a power cap
  that binds below P moves the cap from run to run, and at a small
  ``HYST`` each rise of one unit would keep the core in a dwell across the
  next tick. A core that is still catching up after an event has h set
  and gets no such exemption. The duty term TD at or below DD stays.
* The bit is also clear while the lowest ratio cap of the active PROCHOT,
  VRHOT and thermal sources of the core's plane and of its current peak in
  force by the peak state is below P, or the lowest of their duty caps is
  below Q. These caps, P and Q are taken from the caps that formed T and
  TD of cycle c - 1. THERMTRIP, the droop cap and a current peak in force
  by the stale flag alone are not part of this compare.
* The gate of cycle k is open when every core's catch-up bit of cycle k - 2
  (small build) or k - 3 (large build) is set, and P and Q have held the
  same values in every cycle from k - 4 to k (small) or k - 5 to k (large).
  The second term keeps a tick that comes soon after a change of P or Q
  from being judged on bits formed before the change reached the targets.
  It only acts at ``TICK_CYCLES`` below 6 (small) or 7 (large).

A core whose ceiling cannot rise counts as caught up, so the ramp never
waits on a plane at the top of the table or in its fault state, and nor
does it wait on the ratio of a core held below P by its own cap alone. It
does wait while any other core counts a dwell, while a plane raises its
voltage for such a core, and while PROCHOT, VRHOT, a thermal cap or a
current peak in force by the peak state holds a plane below P or Q. Each wait
of a raise for the regulator is limited by ``DVFS_TIMEOUT`` (Voltage
sequencing). A wait on another source lasts until that source releases or
no longer holds the plane below P and Q, and because P and Q do not rise
meanwhile, its release lifts the cores no higher than P. A VRHOT or thermal
cap of one plane therefore keeps the cores of every plane at P until it
releases, and every plane that it holds below P is held for the power
and current loops.

A plane in its boot wait can still raise its ceiling, so its cores do not
count as caught up once D is above the boot ratio. The boot wait has no
limit while the regulator acknowledge is low and a core of the plane is not
settled. A clock generator that never acknowledges is outside its contract
(Interface contracts), and it keeps the gate closed and P and Q where they
are until reset.

While no other source raises a core's target and its plane is not in its
fault state, every rise of the core's applied ratio during the ramp is at
most ``STEP + max(H, 1) - 1``, and every rise of its duty at most
``DUTY_STEP`` (each step of 0 taken as 1). H is the largest ``HYST`` active in any cycle
since the last step that raised the core's target, counted from the cycle
of the catch-up bits that opened the gate for that step, because a commit
that lowers ``HYST`` while the cores sit within the old hysteresis below P
lifts them by nearly the old value at once. A core whose own cap lies
below P is not waited on, so the later steps can come before the rise
that the last step gave it.

The catch-up bit starts from the hold rule's catch-up test (Hold during
throttle events), on the same values of the same cycles, and both are
formed by the same logic. They differ in five ways:

* The hold bit h is also set while an event holds the core, and stays set
  until the core has caught up. The brake holds every core while it is
  active, so h stays set through the ramp, and the gate uses the catch-up
  test without the hold's event term.
* The gate is the AND of every core's bit, reduced per plane in the stages
  of the plane need (Cause vector) and then over the planes in one more
  stage. The hold bit stays per core.
* The gate bit also takes the compare of other events with P and Q, per
  plane. The hold bit compares the events with the core's own cap.
* The gate is used only at ticks of the ramp, and it is closed after a
  change of P or Q for the depth of its pipeline.
* The gate bit counts the ratio terms as met for a core below P by its
  own cap with h clear. The hold bit has no such exemption.

Regulator faults during a brake
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A plane in its fault state counts as caught up, so the ramp never stalls on
it. The ramp runs to its end while the cores of that plane stay at the
fault's ceiling and their D follows P. The hardware does not ramp a plane
out of its fault state. ``STATUS.VR_TIMEOUT`` is one bit for every plane,
so its clear ends the fault of every faulted plane at once, and each of
them raises to its need VID in one handshake, lifting its cores to the
lower of D and the new ceiling, as after any fault.

The return of such planes is therefore left to software. After a brake
during which planes faulted, software must:

* lower the ``SW_CAP`` ratio of every core of a faulted plane to that
  plane's ceiling (``PLANE_STATE``) or below, and commit;
* clear ``STATUS.VR_TIMEOUT`` only once that commit has loaded;
* then raise those ``SW_CAP`` ratios by at most ``STEP`` per commit until
  they are back at their former values.

A plane whose cores are capped at its ceiling needs no raise when it leaves
its fault state, and each later raise then follows one step of the cores.

Other units
^^^^^^^^^^^

* The brake's ratio cap is part of the no-droop target, so it lowers D' and
  the plane need as PROCHOT does. A brake longer than ``DVFS_HOLD`` lowers
  the planes' voltage, and the release raises it again behind the ramp
  gate, voltage before frequency.
* The brake, in force or ramping, is one more throttle event of the hold
  rule. It is chip-wide, so U is 0 while it holds every core.
* The brake's cause bit is bit 8, set by the rule of Cause vector, and
  residency slot 9 counts it. The assert (0x07) and release (0x08) events
  follow ``HW_STATE.BRAKE`` whatever ``EN`` holds. The ramp end event
  (0x09) is logged when the brake becomes idle, also when that happens at
  the release, and not when a new assertion cuts the ramp short. All three
  have index 0.
* ``STATUS.BRAKE`` is set when the filtered state asserts, whatever ``EN``
  holds, and ``IRQ_EN`` bit 16 passes it to ``irq``.

Reset of the brake
^^^^^^^^^^^^^^^^^^

Reset leaves the brake idle, with P at 255, Q at 32, no ramp, the filter
released and the synchronizer at the released level, whatever the brake was
doing. A reset in mid-brake or mid-ramp therefore returns every core to the
boot ratio, as every reset does.

A line held low through reset is a new assertion. Counting the first edge
with ``rst_n`` high as edge 1, the filtered state asserts at edge 2 + W,
the assert event is logged, ``STATUS.BRAKE`` is set, and the cores take the
brake's caps with the latencies of Latency bounds, within 2 + W + 6 cycles.
Until then every core runs at the boot ratio, with the duty cap of the
PROCHOT reset blanking window in the input modes. The first cycle after
reset can start a transfer to a brake register, as to any other.

Brake requests that meet
^^^^^^^^^^^^^^^^^^^^^^^^

Commits come at ticks, and so do period boundaries, so a commit and a step
can fall in one cycle.

======================================================  ==============================================
Case                                                    Outcome
======================================================  ==============================================
commit in the first cycle of a filtered assertion       the assertion loads P and Q with the
                                                        ``BRAKE_CAP`` and ``EN`` active before the
                                                        commit, and from the next cycle the commit
                                                        acts as on any brake in force (an ``EN`` that
                                                        it sets puts the brake in force from then)
ramp step and a cycle in force at once                  no step is taken, and P and Q take the lower
                                                        of their values before the step and the
                                                        programmed caps
commit and a ramp step in one cycle                     the step uses the ``BRAKE_RAMP`` active before
                                                        the commit, the next period counts with the
                                                        new ``PERIOD``, and a lowered ``BRAKE_CAP``
                                                        field lowers the stepped cap one cycle later,
                                                        unless the step ended the ramp
commit that lowers ``BRAKE_CAP`` in the cycle of the    the brake becomes idle, P and Q stay at 255
step that ends the ramp, or that clears ``EN`` and      and 32, and the new field acts at the next
lowers it while P and Q are 255 and 32                  assertion
commit's lowering and a step in one cycle               the present cap takes the lower of the
(``TICK_CYCLES`` of 1)                                  stepped value and the new field
commit that clears ``EN`` during a brake                the ramp starts in the cycle after the commit
commit that clears ``EN`` during a ramp                 the ramp runs to its end, and the line cannot
                                                        put the brake in force until ``EN`` is set
THERMTRIP during a brake or ramp                        the lower ratio cap wins, and the trip's duty
                                                        of 0 wins or ties with a Q of 0. The ramp runs
                                                        on and ends under the trip, which holds every
                                                        core until reset
PROCHOT and brake caps tied                             both cause bits are set and residency slots 1
                                                        and 9 both count, and each source releases on
                                                        its own while the other keeps its cap. A ramp
                                                        under PROCHOT takes one step and then waits
                                                        for PROCHOT's release, which lifts the cores
                                                        by that step
======================================================  ==============================================

Current limiter
~~~~~~~~~~~~~~~

Each plane's regulator reports its output current (Interface contracts,
Regulator current telemetry). The limiter keeps every plane under two
limits of its regulator. The peak limit is what the supply can carry for
microseconds, and it is answered in a fixed number of cycles by the source
"current peak". The sustained limit is held on an averaged current by a PI
loop per plane, whose output is the ratio cap of the source "current". Both
sources are plane-scope and cap every core of the plane. Bits 15 to 0 of
``ID`` read 3 from the current limiter on.

R0 and R15 below are the ratios of accepted V-F points 0 and 15. A plane is
enabled when its ``ICC_CTRL.EN`` bit is set, and its loop is enabled when
that bit and ``ICC_CTRL.LOOP_EN`` are both set.

Capture and validity
^^^^^^^^^^^^^^^^^^^^

Counting as edge 1 the first rising edge after ``vr_imon_toggle[z]``
changes, the toggle passes two synchronizer flops (edges 1 and 2), and the
code on ``vr_imon[z]`` is captured as the plane's held sample at edge 3.
The peak state, the stale flag, the validity and the peak source's two
flags (in force, and in force by the peak state) are registered at edge 4.

* The toggle level sampled at the edge at which reset ends (Reset) is not a
  sample, so a change before that edge is not a sample. The first sample is
  the first toggle change after it.
* A plane is valid from its first sample until it becomes stale, and again
  from its next sample. Before its first sample it is invalid, its peak
  state is clear and ``ICC_STATE.SAMPLE`` reads 0.
* Each plane has a stale count of ticks. It is 0 after reset, returns to 0
  at the end of every cycle in which a sample is captured, and otherwise
  adds one at the end of every tick cycle, saturating at 65,535. The stale
  flag of cycle k + 1 is set when ``ICC_STALE`` (active in cycle k) is not
  0 and the count in cycle k is at or above it. A capture therefore wins
  over a tick in its own cycle, and a commit that lowers ``ICC_STALE`` to
  the count or below sets the flag at edge 2.
* The count runs from reset, so a plane whose regulator never reports
  becomes stale after ``ICC_STALE`` ticks, whatever ``EN`` holds. A new
  sample clears the flag at edge 4 after its toggle.
* The rise of the stale flag sets ``STATUS.ICC_STALE`` one cycle later and
  logs event 0x62 with the plane's index, whatever ``EN`` holds.
* Each captured sample carries an eligibility bit. It is set when, in
  every cycle from the cycle after the previous capture up to and
  including the cycle of this capture, the plane is neither held (Held
  plane) nor stale. For the first
  sample after reset the interval starts in the first cycle after reset.
  Only eligible samples enter the average. The regulator reports on its
  own schedule, and its code may describe any part of the interval since
  its previous report, up to a mean over all of it, so only a sample
  whose whole interval is free of events, raises and lost telemetry shows
  what the loop's cap allows.
* The interval starts at the previous capture, two cycles after its
  toggle was first seen, so a hold that ends in those cycles is not seen.
  Its share of a code that is a mean over 64 cycles or more is small, but
  a code that gives the current of an instant in those cycles can show a
  held current and still be eligible. A
  capture clears the stale flag one cycle after the capture's cycle, in
  the next sample's interval, so the first two samples after lost
  telemetry are not eligible.

Peak limit
^^^^^^^^^^

The held sample of each plane that has had a sample since reset is
compared in every cycle with
``ICC_PEAK.LIMIT`` and with the release level ``LIMIT - HYST``
(saturating at 0), both active in that cycle. The peak state of cycle
k + 1 is set when the sample of cycle k is at or above ``LIMIT``, clear
when it is below the release level, and otherwise as in cycle k. A plane
with no sample since reset has its state clear, and a stale plane keeps
comparing its held sample. A commit of ``LIMIT`` or ``HYST`` therefore acts on the held sample
without waiting for a new one, and changes the state at edge 2.

* ``HW_STATE.ICC_PEAK`` bit z and ``ICC_STATE[z].PEAK`` show the state,
  whatever ``EN`` holds. Its rise sets ``STATUS.ICC_PEAK`` one cycle later
  and logs event 0x60, and its fall logs event 0x61, both with the plane's
  index and whatever ``EN`` holds.
* The source "current peak" of plane z is in force in cycle k + 1 when the
  plane is enabled in cycle k and its peak state or its stale flag of
  cycle k + 1 is set. It caps every core of the plane at
  ``CAP_CURRENT.RATIO`` and ``CAP_CURRENT.DUTY``. An enabled plane that
  cannot see its current therefore fails safe, and an invalid plane that
  has not yet become stale is not capped.
* The source is in force by the peak state when the peak state is set
  and the plane is not stale, and it is then a throttle event (Hold during
  throttle events, Ramp gate). While the plane is stale the source is in
  force by the stale flag alone, whatever its peak state, and it is an
  own limit of the plane's cores, like ``SW_CAP``, because a plane whose
  telemetry is lost must not hold the power loops or a brake ramp for as
  long as it stays lost. A stale plane keeps the peak state that its held
  sample gives, but that state no longer makes the source an event. Both
  flags of cycle k + 1 reach the resolver together.
* Path: synchronizer (edges 1, 2), capture (3), compare and state (4),
  resolver stage 0 (5), stage 1 (6), stage 2 and ``m_clk_ratio`` (7), duty
  modulator and ``core_clk_en`` (8). The bound is 10 cycles from the
  toggle of a sample at or above ``LIMIT`` to the ratio and enable of every
  core of the plane (Latency bounds), in every configuration, during
  register writes, commits, DVFS transitions, brake ramps and loop and
  allocator runs, none of which the path passes through.
* A release raises the target, so it follows the raise rule.

Sustained loop
^^^^^^^^^^^^^^

The loops of all planes run at a tick, one after another on a shared
datapath. Each run of plane z updates the plane's average, forms its error
and updates its integrator and output. Every value below is exact, in
integer arithmetic, with ``>>>`` an arithmetic shift that rounds towards
minus infinity.

* Average: ``AVG = AVG + (((SAMPLE << 8) - AVG) >>> SHIFT)``, an unsigned
  18-bit value with 8 fraction bits, 0 after reset. The difference is
  formed in 19 signed bits. ``ICC_STATE.AVERAGE`` shows ``AVG >> 8``.
* Error: ``e = ICC_SUSTAINED - (AVG >> 8)``, from the average after this
  run's update, signed 11 bits (-1,023 to 1,023), so it needs no
  saturation.
* Proportional term ``p = KP * e`` (signed, 27 bits). Output ``u =
  clamp((I + p) >>> 8, R0, R15)``, with ``I + p`` formed in 28 signed bits.
  Integrator ``I = clamp(I + KI * e, R0 << 8, R15 << 8)``, 16 bits with 8
  fraction bits, using the integrator from before this run in both
  formulas. ``KP`` and ``KI`` are unsigned with 8 fraction bits, in ratio
  units per code of error.
* The source "current" of plane z is in force while u is below R15, and
  then caps every core of the plane at u. At R15 it is not in force, so an
  unbound loop counts no residency. Every run judges this again at the end
  of cycle RL with its own R15 and the u that it leaves, held and frozen
  runs included, and a back-off judges it again in its own cycle (Peak
  back-off). While the source is not in force, the resolver and the
  allocator see a current cap of 255. ``ICC_STATE.CAP`` shows u.
* Floor: when a run that applies these formulas (the last two rows of the
  table below) has an unclamped output ``(I + p) >>> 8`` below R0,
  ``STATUS.ICC_FLOOR`` is set (no event is logged).

A run of plane z treats the plane by the first row that applies, with the
flags and settings that the run takes (Runs and dropped ticks):

================================  ===============================  ===============================
Plane at the run                  Average                          Integrator and output
================================  ===============================  ===============================
loop not enabled                  updated when ``EN`` is set, the  ``I = R15 << 8`` and u = R15
                                  plane valid and the sample
                                  eligible
enabled loop, invalid or stale    unchanged                        unchanged
enabled loop, held                updated when the sample is       unchanged
                                  eligible
enabled loop, not held, P below   updated when the sample is       the formulas above, bounded
255                               eligible                         by P (Held plane)
enabled loop, not held            updated when the sample is       the formulas above
                                  eligible
================================  ===============================  ===============================

A run that applies the formulas while the plane's back-off flag is set
replaces e by ``min(e, 0)`` (Peak back-off).

A run of an enabled loop whose previous run found the loop not enabled,
or that is the first run since reset, takes ``I = R15 << 8`` and u = R15,
with the R15 of this run, as its integrator and output from before the
run, whatever its row. A loop that is enabled by the commit of a new table
therefore starts from the new R15, and a held or frozen first run leaves
it there, not in force. A plane whose average is not updated still forms
its error from the average it holds. After reset I is ``8 << 8`` and u is
8, the R15 of the reset table, so the source is not in force.

Held plane
^^^^^^^^^^

While an event holds any core of a plane, or a raise of its voltage is in
flight, the plane's current does not show what the loop's cap allows. A
loop that integrated an upward error then would leave the plane capped near
an event's ratio after a PROCHOT pulse, or wind the cap up to R15 during a
regulator handshake and trip the peak limit when the ceiling rises. A loop
that took the samples of a peak trip would see an average below the limit
while the plane trips again and again, and the back-off below could not
walk the cap down.

The power brake holds every core whose own cap lies above P, or whose own
duty lies above Q, through its ramp, which can last thousands of ticks,
while its caps are known. Two rules below keep a load
that trips the peak limit at P from stalling that ramp: a plane whose cores
have caught up under the brake still backs off at a trip (Peak back-off),
and no run lifts a cap from below P to P or above while P is below 255, so
the cap stays below P once a back-off has put it there.

* Plane z is held in cycle k when its held flag or its raise flag of
  cycle k is set. The held flag of cycle k is the OR of the event hold
  bits h (Hold during throttle events) of the plane's cores in cycle k.
  The raise flag of cycle k is set when a raise is in flight: the plane
  need of cycle k (the highest D' of its cores one cycle earlier in the
  small build and two in the large, as sent to the sequencer, Cause
  vector) is above the plane's ceiling register of cycle k, and the
  ceiling can still rise (it is below R15 and the plane is not in its
  fault state, the top flag of the hold rule, of cycle k).
* A held run leaves the integrator and the output as they are. Its average
  still takes an eligible sample.
* A run of a plane that is not held, with P below 255 in the run's cycle
  1, applies the formulas and then bounds its results, with P that of
  cycle 1 and P - 1 taken as 0 when P is 0. Its output is the lower of
  the formulas' u and the larger of P - 1 and the output from before the
  run. Its integrator is the lower of the formulas' I and the larger of
  ``(P - 1) << 8`` and the integrator from before the run. The output
  from before the run is the one that the run reads with the integrator
  in cycle 6 + 2z, or R15 where the run starts from R15. The floor rule
  judges the formulas' unclamped output as before. The bound never
  raises a value, so a cap that a table commit has left below the new R0
  can stay below it.
* Below P the loop therefore regulates as it always does, and it follows
  the ramp up to one unit below P, but a run never lifts a cap from below
  the P of its cycle 1 to that P or above, so a back-off at P stands. A
  lowering of P during a run is not seen by that run. Cores at a cap
  below P are not held by the brake through their ratio, and the ramp
  gate does not wait on their ratio (Ramp gate), while Q still holds them
  if it is below their own duty. A loop whose cores the brake holds leaves
  its cap where it was before the brake, and its cores return to it when
  the ramp passes it. A cap already at P or above is never raised while P
  is below 255.
* A sample whose interval holds a cycle in which the plane was held or
  stale is not eligible (Capture and validity). The average therefore
  holds through an event, the brake, a raise and lost telemetry, and
  takes the first sample whose whole interval lies after them. On a plane
  that no event holds, the sample that trips the peak limit was captured
  before the trip, and it is eligible when its interval was free of
  holds, so the average rises towards the tripping current, while the
  samples under the peak cap, during the dwell that follows and the first
  one after it are not.

The current peak in force by the peak state is one of the hold's events.
A trip sets h, and so holds the plane, from the cycle in which
``m_clk_ratio`` first shows ``CAP_CURRENT`` until its cores have caught
up.

Note that a held plane's loop does not act while a core of it is held,
also when the current is above ``ICC_SUSTAINED``. The peak limit bounds
the current meanwhile, and the loop resumes from its state when the hold
ends.

Peak back-off
^^^^^^^^^^^^^

A plane whose load steps above the peak limit would otherwise cycle
between its ratio and ``CAP_CURRENT``. At each rise of the peak state of a
plane whose loop is enabled and that is neither stale nor held (Held
plane), or that is held only by a brake that its cores have caught up
with, the integrator and the output are
therefore lowered at once to ``BACKOFF`` below the plane's applied ratio,
so repeated trips walk the cap down by ``BACKOFF`` a trip and the loop
settles from below.

* Let c be the first cycle in which the plane's peak state is set after a
  cycle in which it was clear. A back-off takes place in cycle c when the
  plane's loop is enabled (``EN`` and ``LOOP_EN`` active in cycle c), the
  plane is not stale in cycle c, its raise flag of cycle c is clear, and
  either its held flag of cycle c is clear or it has caught up under the
  brake in cycle c. A rise on a plane that an event or a raise holds comes
  from a sample taken while they held the cores below the ratio that the
  loop would allow, so it gives no back-off.
* The plane has caught up under the brake in cycle k when P is below 255
  or Q below 32 in cycle k, and the ramp gate's catch-up bit (Ramp gate)
  of every core of the plane is set in cycle k - 1 (small build) or k - 2
  (large build), the bits that the gate's reduction over the plane holds
  in cycle k. The brake holds a core while P is below its own cap or Q
  below its own duty, for as long as it is active. Cores that have caught
  up under it run at their targets with no other event below P or Q, or
  sit below P through their own caps, so a trip there backs the cap off
  to ``BACKOFF`` below the cores' ratio, P or their own cap below it. The
  tripping sample may span the cores' return from an earlier trip, but it
  is at or above ``LIMIT``, so the current at their ratio is too. Without
  this term, a load that trips at P would close the ramp gate at every
  trip while the held plane's cap stayed above P, and the ramp would
  never end.
* At the end of cycle c the integrator becomes
  ``Ib = max(R0 << 8, min(I, max(0, Amax - BACKOFF) << 8))`` and the
  output ``ub = min(u, Ib >>> 8)``, with I and u their values in cycle c
  and ``BACKOFF`` active in cycle c - 1. The source "current" is judged again
  on ub. R0 and R15 are those of the latest run, a run in progress
  counting from its cycle 3 because it takes them in cycle 2, and 8, from
  the reset table, before the first run.
* Amax of cycle c is the highest ``m_clk_ratio`` among the plane's cores
  in cycle c - 2 in the small build and c - 3 in the large build, taken
  from a maximum tree of one and two stages. The back-off takes
  ``max(0, Amax - BACKOFF)`` from a register loaded at the end of cycle
  c - 1, because the subtract does not fit in the cycle of the back-off.
* ub and ``ICC_STATE.CAP`` show from cycle c + 1, and ub reaches the
  resolver with the latency of a run's output. The cores are under
  ``CAP_CURRENT`` by then, so they return to ub, not to their former
  ratio, when the peak state clears.
* A back-off also sets the plane's back-off flag at the end of cycle c.
  The flag clears at the end of the next cycle in which an eligible sample
  is captured, and reset clears it. A run that takes the flag set in its
  cycle 1 applies the formulas with the error e replaced by ``min(e, 0)``
  in both the proportional and the integral term, so no run raises the
  cap before the average has taken a sample whose whole interval lies
  after the trip's hold. Without it, a run on an average that the holds
  had left below ``ICC_SUSTAINED`` could lift the cap straight back to the
  tripping ratio, and with no eligible sample between the trips the
  plane would trip there for ever.
* A run reads plane z's integrator in cycle 6 + 2z after its tick, writes
  it at the end of cycle 8 + 2z, and writes every output at the end of
  cycle RL. A back-off in cycle 5 + 2z or earlier is seen by the read. A
  back-off in a cycle from 6 + 2z to 8 + 2z acts on the integrator as
  above, and the run's integrator write then stores the lower of its own
  result and Ib. A back-off in a cycle from 6 + 2z to RL acts on the output
  as above, and the run's output write then stores the lower of its own u
  and ub, judged with the run's R15. For a back-off in the cycle of a
  write, Ib and ub are the values that it forms in that cycle. A run that
  leaves the integrator and the output unchanged writes neither, so such a
  back-off stands.

Runs and dropped ticks
^^^^^^^^^^^^^^^^^^^^^^

A run starts at a tick that the limiter takes, counted from cycle 0, the
tick cycle. It lasts RL cycles: RL is 22 in the large build and 10 in the
small build (2 * NUM_PLANES + 6). The limiter takes the first tick after
reset and drops every tick that comes RL or fewer cycles after the last
tick it took, for the average and the loops together. It drops ticks on
its own count, whatever the power loops do with the same tick, so at
``TICK_CYCLES`` of 22 (large) or 10 (small) and below it takes every other
tick or fewer, and from 23 (large) or 11 (small) it takes every tick.

* The run takes, as they are in cycle 1: ``EN``, ``LOOP_EN``, ``SHIFT``,
  ``ICC_SUSTAINED``, ``KP`` and ``KI`` (active copies, a commit at the
  run's tick included), P, and each
  plane's held sample with its eligibility bit, its valid and stale flags,
  whether it is held (the OR of its held flag and raise flag) and its
  back-off flag. R0 and R15 are those
  of the table accepted in cycle 2, which is the table of a commit at the
  run's tick when that table passed its check. A run keeps all of them to
  its end, so a commit at a dropped tick acts from the next taken tick.
* Plane z's average is written at the end of cycle 2 + 2z, and
  ``ICC_STATE[z].AVERAGE`` shows it from cycle 3 + 2z.
* Every plane's output u, the activity of the source "current" and
  ``ICC_STATE.CAP`` change together at the end of cycle RL, so they show
  their new values from cycle RL + 1 (23 in the large build, 11 in the
  small), before the power loops' report of the same tick in cycle 40. A
  lower cap shows on ``m_clk_ratio`` of the plane's cores in cycle RL + 4.
  A back-off is the one change between runs (Peak back-off).
  ``STATUS.ICC_FLOOR`` reads set from cycle RL + 2.
* The power loops' usable sum A* of a tick is formed in the tick cycle, so
  it uses the current caps of the limiter's previous run. The allocator
  run that starts at the report reads the caps of this run (Budget
  allocation).

Disabled planes and reset
^^^^^^^^^^^^^^^^^^^^^^^^^

A plane with ``EN`` clear has no peak source, and at every run its loop
returns to ``I = R15 << 8`` with u at R15, so the source "current" is not
in force. Its capture, peak state, stale flag, events and status bits work
as for an enabled plane, and its average freezes. Clearing ``LOOP_EN`` alone
returns every loop to R15 at the next run and leaves the averages and the
peak limit working. A commit that sets ``EN`` or ``LOOP_EN`` starts the loop
at the next taken tick from the R15 of that run and the average it holds
(Sustained loop).

Reset gives every plane no valid sample, a stale count of 0, the peak state
and stale flag clear, an average of 0, an integrator of ``8 << 8`` and an
output of 8 (not in force), and no run in progress. With ``EN`` clear at
reset, a platform without current telemetry is never capped, while its
stale flags rise ``ICC_STALE`` ticks after reset with their status bit and
event. The first cycle after reset can start a transfer to any limiter
register, as to any other.

Settling of the sustained loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The loop is worked out on a plant in which a plane's current at a fixed
voltage is a constant leakage plus g codes for every ratio unit of its
cores' mean applied ratio (the regulator model, below). With
``TICK_CYCLES`` 425 and ``DWELL`` 425, a change of u reaches the samples 1
to 4 runs later: a lowering reaches ``m_clk_ratio`` in RL + 4 cycles and a
raise after the dwell, and the regulator reports up to 1,024 cycles later.
The average adds a lag of about ``2^SHIFT`` runs. Per run, the integral
path removes ``g * KI / 256`` of the error and the proportional path acts
within the delay with ``g * KP / 256``. A gain pair must therefore settle
at g of 2 within 50 runs and stay well damped at g of 6 with a delay of 4
runs. We stepped this loop run by run as a linear model, with the
delays above and the sample phases of the regulator model, and took for
each window the pair with the shortest worst settling over KP in steps of
32 and KI in steps of 4. In each pair the PI's zero, at ``1 - KI / KP``
per run, lies just below the average's pole at ``1 - 2^-SHIFT``, so the
proportional term takes most of the average's lag:

=========  ====  ====  =====================
``SHIFT``  KP    KI    worst runs to settle
=========  ====  ====  =====================
2          96    28    20
3          160   32    20
4          288   48    20
=========  ====  ====  =====================

The last column is the same model's result for g of 2 to 6, settled
ratios of 100 to 180, sample periods of 64 to 1,024 cycles and the load
steps below, with the noise of the regulator model. It is the worst number of runs from a step to
the last run outside 2% of ``ICC_SUSTAINED``. At ``SHIFT`` of 5 the best
pair found on the same model needs about 30 runs and at 6 about 50, with
no margin for the plant, so the field accepts 2 to 4 and clamps a write
outside them. At 1 and 0 the average passes the regulator's noise and its
sample steps almost unfiltered. The loop gain of a run, ``g * KP / 256``
and ``g * KI / 256``, does not depend on ``ICC_SUSTAINED``, so the range
of targets below leaves the table as it is.

The target is specified under these conditions, on both builds:

* ``TICK_CYCLES`` 425, ``DWELL`` 425, ``HYST`` 1, the gains of the table
  for the ``SHIFT`` under test (2, 3 and 4), ``LOOP_EN`` and every plane's
  ``EN`` set, ``ICC_PEAK.LIMIT`` 1023 and ``HYST`` 16, ``CAP_CURRENT``
  ratio 60 and duty 16, ``BACKOFF`` 8, and ``ICC_STALE`` by the rule of
  Regulator current telemetry.
* A V-F table with R15 of 240 and one VID for every point whose ratio is
  80 or more, so the settled ratios never move a plane's voltage. No other
  source throttles (power loops and allocator off, ``SW_CAP`` at 255).
* The regulator model: each plane's current is a constant leakage of 0 to
  100 codes plus g times the mean over its cores of ``m_clk_ratio`` times
  the duty, with g from 2 to 6 codes per ratio unit, plus noise of -2 to +2
  codes, uniform and independent per sample. The code sent is that current
  rounded and clamped to 0 and 1023, every 64 to 1,024 cycles at a phase
  asynchronous to ``clk``.
* ``ICC_SUSTAINED`` from 400 to 660, with the workload chosen so that the
  settled ratio lies from 100 to 180 and g from 2 to 6 before and after
  each step.
* Load steps of g by factors of 1.25, 1.5, 0.8 and 0.67, each from a
  settled loop. The highest current then comes just after a step of 1.5,
  at most 1.5 times ``ICC_SUSTAINED`` plus the noise, 992 codes, so no
  sample reaches ``LIMIT`` and neither the current peak nor the back-off
  acts. Before the first step the loop comes down from R15, where the
  current can reach the clamp and trip the peak limit. That start is not
  measured.
* Settling is counted in runs from the first run after the step, and the
  average is ``AVG / 256`` with its fraction. It settles at the first run
  after which it stays within 2% of ``ICC_SUSTAINED`` until the next step,
  at least 100 runs later. The target is 50 runs.

A plane whose settled ratio lies at a boundary between two V-F points with
different VIDs can cycle through the voltage lowering after ``DVFS_HOLD``
and the raise that follows, with an amplitude of that voltage step's share
of the current. The settling target is not specified there.

Back-off settling
^^^^^^^^^^^^^^^^^

Under the conditions above with ``SHIFT`` 3 and ``ICC_SUSTAINED`` from 400
to 480, ``ICC_PEAK.LIMIT`` at 1.25 times ``ICC_SUSTAINED``, a load step
from a settled loop that takes the plane's current at its applied ratio to
1.25 and to 1.5 times ``LIMIT`` trips the peak limit. The highest current,
1.875 times ``ICC_SUSTAINED``, is at most 900 codes plus the noise, below
the clamp. The average then settles within 2% of ``ICC_SUSTAINED`` inside
50 runs of the step, by the measure above. The number of trips is measured
and reported, and is not a target.

Each trip of a plane that is not held lowers its integrator and output to
``BACKOFF`` below the applied ratio at once. The cores come back from
``CAP_CURRENT`` to that cap after the dwell, the next sample trips again
while the current there is still at or above ``LIMIT``, and each trip
lowers the cap by ``BACKOFF`` more. The samples taken at the cap between
trips, and a tripping sample whose interval was free of holds, enter the
average, while the samples under the peak cap and the first one after
each hold do not, so the error turns negative and the loop's own runs cut
the cap further. With the back-off alone, a plane
settled at ratio r with leakage Lk trips
``1 + floor(r * (k - 1) * LIMIT / ((k * LIMIT - Lk) * BACKOFF))`` times
after a step to k times ``LIMIT``, counted on the current without noise.
That is 6 at 1.25 and 9 at 1.5 at r 180, Lk 100 and ``ICC_SUSTAINED``
400, and 3 and 5 at r 100 with no leakage. Trips come a sample period,
the dwell and up to one more sample period apart, about 1 to 5 runs.

The step of 1.5 times ``LIMIT`` is also made with the brake, under the
same conditions and from a loop settled before the brake at a ratio of 150
to 180, above both brake ratios, in two cases:

* A 20-tick brake with ``BRAKE_CAP`` at its reset value (ratio 8, duty
  16) and ``BRAKE_RAMP`` with ``PERIOD`` 4, ``STEP`` 32 and ``DUTY_STEP``
  4. The step comes two runs after ``HW_STATE.BRAKE_RAMP`` is first read
  set, so the cores trip the peak limit at P while the ramp climbs.
* A 20-tick brake with ``BRAKE_CAP`` ratio 136 and duty 32 and
  ``BRAKE_RAMP`` with ``PERIOD`` 10, ``STEP`` 8 and ``DUTY_STEP`` 2, and
  g stepped in the middle of the brake so that the current at P is 1.5
  times ``LIMIT``. The cores trip at P while the brake is in force.

In both, the brake holds every core, whose caps lie above P, and so every
plane. Once a plane's
cores have caught up at P and Q, a trip at P backs its cap off to
``BACKOFF`` below the cores' ratio (Peak back-off), and no run raises the
cap from below P to P or above while P is below 255 (Held plane). Its cores then run
at their current cap below P, where the ramp gate no longer waits on
their ratio (Ramp gate). Once Q has reached 32 and the cap binds, their
samples enter the average, further trips walk the cap down as above, and
the loop settles below P while P and Q climb. Each trip closes the ramp gate for
the ticks until the cores have caught up, and the trips end once the caps
are below the current at ``LIMIT``. The ramp takes at least ``max(ceil((255 - P) /
STEP), ceil((32 - Q) / DUTY_STEP))`` periods, 32 and 150 ticks, one tick
more for each step that lifts the cores after a dwell that spans a tick,
and the raises of the planes' voltage. Each trip adds at most ``PERIOD``
ticks and the trip's own hold of about 1 to 5 runs. The ramp must end
within 300 runs of the step,
and the average must then settle within 2% of ``ICC_SUSTAINED`` inside 50
runs of the ramp's end, by the measure above. The length of the ramp and
the number of trips are measured and reported, and are not targets.

The ramp ends under repeated trips only through the plane's loop. A plane
whose loop is not enabled trips again at P after each dwell, so the gate
stays open only from the cores' catch-up at P to the next trip, about one
sample period. A ramp whose ``PERIOD`` is longer than that does not step,
and P and Q stay where they are until the load falls below ``LIMIT`` at
P.

Quantization
^^^^^^^^^^^^

The double-precision copy of the loop runs the same average, error and PI
in real arithmetic, with no truncation and a real output, closing its own
loop on the same plant, workload and noise sequence. Under the settling
conditions, from 50 runs after each step, its average and that of the
fixed-point loop differ by at most 1% of ``ICC_SUSTAINED``. The fixed-point
error is taken from the integer part of the average, so its loop settles
with the average up to one code above ``ICC_SUSTAINED``, and its integer
output dithers between neighbouring ratios by g codes, which the average
smooths by its window. Both stay below 1% at ``ICC_SUSTAINED`` of 400 or
more.

Limiter requests that meet
^^^^^^^^^^^^^^^^^^^^^^^^^^

======================================================  ==============================================
Case                                                    Outcome
======================================================  ==============================================
commit at a tick that the limiter takes                 the run uses the new settings and, for a
                                                        table that passed its check, the new R0 and
                                                        R15
commit at a tick that the limiter drops                 the run in progress keeps its settings; the
                                                        new ones act from the next taken tick, while
                                                        ``LIMIT``, ``HYST``, ``ICC_STALE``, ``EN`` (for
                                                        the peak source) and ``CAP_CURRENT`` act
                                                        from edge 2 as always, and ``BACKOFF`` from
                                                        edge 3 (Peak back-off)
sample captured in a tick cycle                         the stale count returns to 0 and the tick is
                                                        not counted
sample captured in the cycle in which the count first   the flag is set for one cycle, from the edge
shows ``ICC_STALE`` (its first cycle at the limit)      of the capture, with its status bit and
                                                        event; an enabled plane's cores take
                                                        ``CAP_CURRENT`` and return after the dwell
commit that lowers ``ICC_STALE`` to the count or below  stale from edge 2
peak state set and plane stale together                 one peak source, with one cap; each flag has
                                                        its own event and status bit, and the source
                                                        stays in force until both have cleared. It
                                                        is an own limit while the plane is stale,
                                                        and a throttle event when a sample ends the
                                                        stale flag with the peak state still set
enabled plane stale with its peak state clear           the cores are capped at ``CAP_CURRENT`` as an
                                                        own limit: h stays clear, the ramp gate does
                                                        not wait on it, and the allocator caps the
                                                        plane's cores at ``CAP_CURRENT.RATIO``
commit that lowers ``LIMIT`` to or below the held       peak state at edge 2, the cores capped at edge
sample of an enabled plane                              5 (ratio) and 6 (enable), a back-off at the
                                                        rise by the rule of Peak back-off, which
                                                        judges the held and raise flags and the
                                                        catch-up under the brake in the rise's
                                                        cycle
commit that raises the release level above the held     peak state clears at edge 2, and the cores
sample                                                  follow the raise rule
back-off of plane z in cycle 6 + 2z, 7 + 2z or 8 + 2z   the integrator takes the lower of the run's
of a run                                                result and Ib, and the output the lower of
                                                        the run's u and ub
back-off of plane z from cycle 9 + 2z to RL of a run    the back-off's Ib stands, and the output
                                                        takes the lower of the run's u and ub
peak rise while the plane is stale or raising, held     no back-off
without having caught up under the brake, or its loop
is off
peak rise and a held or frozen run                      the back-off's Ib and ub stand
back-off of plane z after a commit that enables its     the first run writes ``R15 << 8`` and R15 as
loop, up to the end of the first enabled run, when      a run that applies the formulas writes its
that run is held or frozen                              result: a back-off before cycle 6 + 2z of
                                                        the run, including one before its tick, is
                                                        replaced by R15, and one from cycle 6 + 2z
                                                        to RL meets the run as in the two rows of a
                                                        back-off in a run above
commit at a taken tick that enables a loop and loads a  the run starts from the new R15, with I at
table with another R15                                  ``R15 << 8`` and u at R15
sample captured in the cycle of a run's cycle 1         the run takes the sample held in cycle 1,
                                                        which is the one before the capture
======================================================  ==============================================

Other units
^^^^^^^^^^^

* Both current caps enter the resolver in stage 0, in the per-plane merge
  with PROCHOT, VRHOT, thermal, THERMTRIP and the brake, so they reach the
  cores with the latency of a committed source cap from the cycle in which
  they change. No latency of another source changes.
* Both are part of the no-droop target, so a plane held down by either
  lowers D', its need and, after ``DVFS_HOLD``, its voltage, which lowers
  its current further.
* The current peak in force by the peak state is a throttle event of the
  hold rule and of the brake's ramp gate. The sustained cap, and the
  current peak in force by the stale flag alone, are own limits of every
  core of the plane, like ``SW_CAP`` (Hold during throttle events, Budget
  allocation).
* Cause bit 9 is the current peak and bit 10 the current source, each set
  by the rule of Cause vector, and residency slots 10 and 11 count them.

Temperature sensors
~~~~~~~~~~~~~~~~~~~

* The toggle level sampled at the edge at which reset ends (Reset) is not a
  sample, so a change before that edge is not a sample. The first sample is
  the first toggle change after it.
* Counting as edge 1 the first rising edge after ``sensor_toggle[s]``
  changes, the toggle passes two synchronizer flops (edges 1 and 2) and the
  code is captured at edge 3. The trimmed code, VALID, LOW and HIGH of
  ``SENSOR_VALUE`` change at edge 4, with the sensor's threshold compares,
  and the zone warm, chip hot and trip states at edge 5. After a commit of
  ``SENSOR_TRIM`` or ``SENSOR_RANGE`` they change at edge 2 and the states
  at edge 3. ``SENSOR_VALUE.STALE`` is the stale flag.
* The stale count and flag follow the rule of the current telemetry
  (Current limiter, Capture and validity), with ``STALE_TICKS``.
* The trimmed code is the captured code plus the signed trim, saturated to
  0 and 1023.
* A sensor is invalid before its first sample after reset, when no sample has
  arrived for ``STALE_TICKS`` ticks (stale), or when the trimmed code is below
  ``LOW`` (low). A trimmed code above ``HIGH`` is clamped to 1023 (full scale),
  stays valid and sets its high flag.
* Zone z is warm when any valid sensor of the zone is at or above T0, and stays
  warm until every valid sensor of the zone is below T0 - H0 (saturating at 0).
  The chip is hot by the same rule with T1 and H1 over all sensors.
* THERMTRIP latches when ``TRIP_EN`` is set and two valid sensors are at or
  above ``TRIP``, or when ``LOSS_TRIP_EN`` is set and every sensor of one zone
  is invalid. It clears only on reset. While it is set, every core's enable is
  held low and its ratio is capped at the ratio of accepted V-F point 0.
* Zone maxima and the chip maximum are taken over valid sensors. A zone with
  no valid sensor reports a maximum of 0 with VALID = 0.
* The stale count runs from reset, so a sensor that never reports becomes
  stale, with its status bit, after ``STALE_TICKS`` ticks. The low and high
  flags stay clear until a sensor's first sample. Before that sample,
  ``SENSOR_VALUE`` shows the trim applied to code 0.
* When ``LOW`` is programmed above ``HIGH``, a code that is both low and high
  is low (invalid).
* The two-sensor trip counts valid sensors across the whole chip. Setting
  ``LOSS_TRIP_EN`` while a zone has no valid sensor trips the chip at once, so
  software sets it only after every zone has reported.

Latency bounds
~~~~~~~~~~~~~~

Every path has a fixed latency. Bounds are given from a port, in the
convention above. W is the programmed filter width of the change (assert or
deassert), at least 1.

=================================================  ==========================  ======  =====
Path                                               Output                      Design  Bound
=================================================  ==========================  ======  =====
``prochot_n_i`` change                             every core's m_clk_ratio    W + 5   W + 8
``prochot_n_i`` change                             every core's core_clk_en    W + 6   W + 8
``vrhot_n_i[z]`` change                            plane z cores' ratio        W + 5   W + 8
``vrhot_n_i[z]`` change                            plane z cores' enable       W + 6   W + 8
``pwrbrk_n_i`` fall with ``BRAKE_CTRL.EN`` set     every core's m_clk_ratio    W + 5   W + 8
``pwrbrk_n_i`` fall with ``BRAKE_CTRL.EN`` set     every core's core_clk_en    W + 6   W + 8
``vr_imon_toggle[z]`` with a code at or above      plane z cores' ratio        7       10
LIMIT, plane z enabled
``vr_imon_toggle[z]`` with a code at or above      plane z cores' enable       8       10
LIMIT, plane z enabled
``sensor_toggle`` with a code crossing T1          prochot_n_oe                6       8
``sensor_toggle`` with a code crossing TRIP        thermtrip_n                 6       8
``sensor_toggle`` with a code crossing T0/T1       affected cores' ratio       8       10
``sensor_toggle`` with a tripping code             every core's enable low     9       10
``droop_margin`` crossing                          that core's core_skip       3       3
``droop_margin`` below HEAVY                       that core's ratio           5       5
commit cycle with a lower SW or source cap         that core's ratio           4       4
commit cycle with a lower duty cap                 that core's enable          5       5
commit cycle with a lower accepted point 0         a tripped core's ratio      5       5
commit cycle of a mode that asserts PROCHOT        every core's m_clk_ratio    5       5
commit cycle of a mode that asserts PROCHOT        every core's core_clk_en    6       6
commit cycle of a new drive request                prochot_n_oe                2       2
commit cycle of ``VRHOT_EN`` that asserts VRHOT    plane z cores' ratio        5       5
commit cycle of ``VRHOT_EN`` that asserts VRHOT    plane z cores' enable       6       6
commit cycle of a threshold that sets a state      affected cores' ratio       6       6
commit cycle of a threshold that moves chip hot    prochot_n_oe                4       4
commit cycle of a threshold that trips             thermtrip_n                 4       4
commit cycle of a threshold that trips             every core's enable low     7       7
commit cycle of ``TRIP_EN`` or ``LOSS_TRIP_EN``    thermtrip_n                 3       3
that trips
commit cycle of ``TRIP_EN`` or ``LOSS_TRIP_EN``    every core's enable low     6       6
that trips
commit cycle that sets ``DROOP_EN`` in a droop     that core's core_skip       3       3
commit cycle that sets ``DROOP_EN`` below HEAVY    that core's ratio           5       5
commit cycle of ``EN`` that puts the brake in      every core's m_clk_ratio    4       4
force, or of a lower ``BRAKE_CAP.RATIO``
commit cycle of ``EN`` that puts the brake in      every core's core_clk_en    5       5
force, or of a lower ``BRAKE_CAP.DUTY``
commit cycle of a ``BRAKE_FILTER`` width that      every core's m_clk_ratio    5       5
asserts the brake with ``EN`` set
commit cycle of a ``BRAKE_FILTER`` width that      every core's core_clk_en    6       6
asserts the brake with ``EN`` set
commit cycle of a lower ``CAP_CURRENT.RATIO``      plane z cores' ratio        4       4
with plane z's current peak in force
commit cycle of a lower ``CAP_CURRENT.DUTY``       plane z cores' enable       5       5
with plane z's current peak in force
commit cycle of ``LIMIT`` or ``HYST`` that sets    plane z cores' ratio        5       5
plane z's peak state, plane z enabled
commit cycle of ``LIMIT`` or ``HYST`` that sets    plane z cores' enable       6       6
plane z's peak state, plane z enabled
commit cycle of ``EN`` that puts plane z's         plane z cores' ratio        5       5
current peak in force (peak state or stale set)
commit cycle of ``EN`` that puts plane z's         plane z cores' enable       6       6
current peak in force (peak state or stale set)
tick taken by the limiter with a lower             plane z cores' ratio        RL + 4  RL + 4
sustained cap for plane z
=================================================  ==========================  ======  =====

The commit rows are exact. A commit loads every active copy at edge 1, and
each unit reads its fields from there:

* The THERMTRIP cap is the ratio of accepted point 0. The table check takes
  the cycle after the commit and the accepted table is loaded at its end, one
  cycle later than a committed cap, so a new point 0 reaches the cores after
  the resolver's three stages at the commit plus 5.
* ``PIN_CTRL`` and ``VRHOT_EN`` are applied by the pin unit's output
  registers at edge 2. A mode that asserts the external PROCHOT state (an
  input mode set while the filter state, the drive or the blanking window is
  asserted) or a ``VRHOT_EN`` bit set while the plane's filter state is
  asserted therefore caps the cores one cycle later than a committed cap. A
  new drive request is a change of ``PROCHOT_OUT_EN`` or ``PROCHOT_FORCE``
  that moves ``prochot_n_oe``, in either direction.
* ``THERM_T0``, ``THERM_T1`` and ``THERM_TRIP``, with the hysteresis H0 and
  H1, act on the trimmed values that the sensors already hold. The zone
  warm, chip hot and trip states change at edge 3, ``thermtrip_n`` and
  ``prochot_n_oe`` follow at edge 4, and the cores' ratios after the
  resolver's three stages at edge 6. A state is set by a threshold lowered
  to or below a valid value. It ends when a threshold or hysteresis puts its
  release level above every valid value of the zone (or of the chip), and
  an end of chip hot drops ``prochot_n_oe`` at edge 4.
* A sensor's stale flag and VALID are registered with its threshold
  compares, so the flag reaches the zone warm, chip hot and trip states one
  edge after it is set, one edge sooner than a captured code: counting as
  edge 1 the end of the tick cycle at which the stale count reaches
  ``STALE_TICKS``, or a commit that lowers ``STALE_TICKS`` to the count or
  below, the flag and VALID change at edge 2 and the states at edge 3, as
  for a threshold commit.
* ``TRIP_EN`` and ``LOSS_TRIP_EN`` act at the trip latch, on the votes and
  the validity that the sensors already hold, so a commit of either that
  trips latches the trip at edge 2 and drives ``thermtrip_n`` low at edge 3.
* The resolver takes ``DWELL`` and ``HYST`` at edge 2 (Cause vector).
* A ``DROOP_EN`` bit applies to the droop state register at edge 2, for a
  set bit as for a cleared one, so a core whose margin is already below
  LIGHT or HEAVY skips from edge 3 and, below HEAVY, is capped from edge 5.
* ``ICC_PEAK.LIMIT`` and ``HYST`` act on the held samples in the cycle
  after the commit, so the peak state changes at edge 2 and the cores
  follow one cycle later than a committed cap, as for ``PIN_CTRL``. So
  does an ``ICC_CTRL.EN`` bit set while its plane's peak state or stale
  flag is set. The ``CAP_CURRENT`` rows apply while the current peak is in
  force, and the tick row counts from the tick cycle as cycle 0, with RL
  22 in the large build and 10 in the small (Current limiter, Runs and
  dropped ticks). A release, by a cleared state or ``EN``, follows the
  raise rule.
* ``BRAKE_CTRL.EN`` and ``BRAKE_CAP`` act on the brake's present caps in
  the cycle after the commit, and the resolver takes the new caps at edge
  2, as it takes a committed source cap. The ``EN`` rows apply whenever
  the filtered state is asserted, and the cap rows while the brake is in
  force or ramping. A lower cap is a field value below both its previous
  value and the present cap. ``BRAKE_FILTER`` acts on the filter
  count in the cycle after the commit, so a width that the count already
  meets changes the filtered state at edge 2, and the cores follow one
  cycle later than a committed cap, as for ``PIN_CTRL``.

The bounds are for a cap taking effect. A release raises the target, so it
follows the raise rule. With a rise of at least HYST, the new ratio shows
``DWELL - 1`` cycles after the cycle in which a cap on the same path would
show. A lowering of the ceiling reaches ``m_clk_ratio`` 2 cycles after the
ceiling register changes. The droop rows apply once the droop unit is in the
build.

Droop response
~~~~~~~~~~~~~~

Each core has its own droop state. The margin code is registered at the port
(edge 1) and compared with ``DROOP_CTRL.LIGHT`` and ``DROOP_CTRL.HEAVY`` in the
next stage (edge 2).

* The skip request asserts at edge 2 when the code is below LIGHT or below
  HEAVY, and ``core_skip`` follows at edge 3. The heavy state asserts at edge 2
  when the code is below HEAVY, and caps the core's ratio at ``DROOP_RATIO``
  from edge 5.
* Both release together once the code has been at or above both thresholds for
  ``QUIET`` consecutive samples (0 acts as 1). A heavy state that falls back to
  a light droop stays heavy until that release.
* A core whose ``DROOP_EN`` bit is clear has neither state, from the edge
  after the commit loads the active copy. A bit that is set takes effect at
  the same edge, so a core whose code is already below a threshold enters
  its states there (see Latency bounds).
* The rise of a core's heavy state sets ``STATUS.DROOP_HEAVY`` and logs an
  event with the core's index.

Voltage sequencing
~~~~~~~~~~~~~~~~~~

Each plane has its own sequencer. It uses the V-F table it last accepted. The
table is accepted at a commit when both VID and ratio are non-decreasing from
point 0 to point 15. A commit that loads a table that is not monotone leaves the
accepted table as it was (including the THERMTRIP ratio of point 0) and sets
``STATUS.VF_REJECT``. The ``VF_POINT`` registers still read back what was
written. After reset the accepted table is the reset table.

The plane's need is the VID of the lowest accepted point whose ratio is at or
above the plane's highest no-droop desired ratio, or the VID of point 15 when
no point covers it. The plane's ceiling is the ratio of the highest accepted
point whose VID is at or below the plane's safe VID, or the boot ratio when no
point is. The safe VID is the lowest of the acknowledged VID and any lower VID
the sequencer has committed to.

* No core of a plane is ever given a ratio above its plane's ceiling, two
  cycles after the ceiling register falls at the latest.
* Raise: when the need is above the acknowledged VID, the sequencer presents
  the need on ``m_vr_vid`` and raises ``m_vr_req``. When the synchronized
  acknowledge rises, the acknowledged VID becomes the requested one (so the
  ceiling rises), ``m_vr_req`` drops, and the sequencer waits for the
  acknowledge to fall before its next request.
* Lower: when the need has been below the acknowledged VID at every tick for
  ``DVFS_HOLD`` ticks, the need of that moment becomes the target and the safe
  VID, so the ceiling falls. The sequencer waits at least two cycles, then until
  every core of the plane is settled at a ratio at or below the new ceiling,
  and only then raises ``m_vr_req`` with the target. A need that rises above
  the target before the request goes out abandons the lowering, and the safe
  VID returns to the acknowledged VID. The acknowledge completes the lowering
  as for a raise.
* Timeout: each wait for the acknowledge to rise or to fall has a limit of
  ``DVFS_TIMEOUT`` ticks (0 acts as 1), and runs out in the first cycle in
  which its count of ticks, that cycle's tick included, is at or above the
  limit. On a timeout ``m_vr_req`` drops, the
  acknowledged VID becomes the lower of itself and the requested VID, the plane
  enters its fault state and ``STATUS.VR_TIMEOUT`` is set. The plane leaves the
  fault state when software clears ``STATUS.VR_TIMEOUT``. It then waits for the
  acknowledge to be low, with the same limit, before any request.
* The wait for the acknowledge to rise after ``m_vr_req`` rises, and the wait
  for it to fall after ``m_vr_req`` drops, have their limits, counted from the
  edge of ``m_vr_req``. An acknowledge seen in the cycle in which a limit runs
  out wins over the timeout. While the cores of a lowering plane do not
  settle, the lowering waits without limit.
* A request is only made while the synchronized acknowledge is low. An
  acknowledge that is high with no request (after reset, or a spurious one)
  holds a waiting request back for at most ``DVFS_TIMEOUT`` ticks, as
  described under Waits for a low acknowledge below.
* A lowering goes out when its target is put on ``m_vr_vid``, one cycle before
  ``m_vr_req`` rises. A need that rises after that cycle no longer abandons
  it. ``PLANE_STATE`` shows the previous state during that setup cycle.
* The hold counts ticks. A tick at which the need is not below the
  acknowledged VID restarts it, and ``DVFS_HOLD`` of 0 acts as 1. A lowered
  hold applies from the first tick after its commit (see Field rules).
* ``m_vr_vid`` takes the requested VID one cycle before ``m_vr_req`` rises.
* The fault state of every faulted plane ends once software has cleared
  ``STATUS.VR_TIMEOUT``, which is one bit for all planes.
* After reset the plane's voltage is unknown and its ceiling is the boot ratio.
  The ``m_vr_ack`` synchronizer resets to 1, so only a low level sampled from
  the pin permits the first request. The sequencer waits for the acknowledge to
  be low and for every core of the plane to be settled at a ratio at or below
  the boot ratio, then requests the boot VID (0x40). The ceiling stays at the
  boot ratio until that handshake completes. A boot handshake that times out
  leaves the acknowledged VID at 0 and is retried after the fault is cleared.
  The acknowledged VID reads 0 until the boot handshake completes, and the
  boot handshake logs no raise event.
* ``m_vr_vid`` holds the last requested VID, and it never changes while
  ``m_vr_req`` is high.
* ``PLANE_STATE[z]`` shows the acknowledged VID, the safe VID, the ceiling, the
  state (0 boot wait, 1 boot request, 2 idle, 3 raise, 4 lowering clamp,
  5 lowering request, 6 release wait, 7 fault) and the fault flag.
* A completed raise or lowering logs an event with the plane's index. A timeout
  logs one as well.

Waits for a low acknowledge
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A request is waiting in these cases, and only in them:

==========================  ==================================================
State                       A request is waiting while
==========================  ==================================================
0 boot wait                 always
2 idle                      the need VID is above the acknowledged VID, or a
                            setup cycle is held back by the acknowledge
4 lowering clamp            always
==========================  ==================================================

A setup cycle that the acknowledge holds back keeps its state and the VID
it put on ``m_vr_vid``. The request goes out with that VID in the first
cycle in which the synchronized acknowledge is low, also when the need has
changed since, and no lowering starts from idle while it waits.

Each plane has one acknowledge count, in ticks. It counts the ticks at
which a request is waiting and the synchronized acknowledge is high, holds
its value while no request is waiting, and restarts from 0 in every cycle
in which the synchronized acknowledge is low and at every entry to the
fault state. A need that falls and rises again, or a lowering that is
abandoned and started again, therefore does not restart it while the
acknowledge stays high. As for every other limit, a tick in the first cycle
of the count counts, and the limit runs out in the cycle in which a
waiting request finds the count, that cycle's tick included, at
``DVFS_TIMEOUT`` or above (0 acts as 1),
which includes the cycle after a commit lowers ``DVFS_TIMEOUT`` to the count
or below. A low acknowledge seen in the cycle in which the limit runs out
wins, and the request goes ahead as usual. The limit runs out whether or
not the cores of the plane are settled, because a high acknowledge with no
request is a regulator fault whatever the cores do. In the lowering clamp
it wins over an abandon seen in the same cycle.

When the limit runs out, nothing is requested and ``m_vr_req`` stays low:

* The plane enters its fault state (``PLANE_STATE`` state 7 with the fault
  flag) from the next cycle, and a timeout event with the plane's index is
  logged, as for any timeout. ``STATUS.VR_TIMEOUT`` reads set one cycle
  later, from the second cycle after the limit ran out, and ``irq`` (with
  the bit enabled) rises in the third.
* The acknowledged VID and the safe VID both take the safe VID of that
  cycle. In idle this is the acknowledged VID, so neither changes. In the
  lowering clamp it is the lowering's target, so the acknowledged VID falls
  to it and the lowering is dropped. In the boot wait both stay 0. The
  ceiling therefore never rises at such a timeout, and it falls only in the
  cycle that a lowering's target already set.
* ``m_vr_vid`` keeps its value. A VID that a held-back setup cycle presented
  stays on it, with ``m_vr_req`` low.
* The fault state ends as for any other timeout, once software clears
  ``STATUS.VR_TIMEOUT``. The plane then waits in the release wait, with the
  limit of that wait counted from its first cycle, for the acknowledge to be
  low. A plane on which no handshake has completed since reset then returns
  to the boot wait, and any other to idle, where a need above the
  acknowledged VID raises the plane with a full handshake.

An acknowledge that is high in idle while no raise is needed is not a
fault, and the count holds. A clear of ``STATUS.VR_TIMEOUT`` in the cycle in
which another plane's timeout sets the bit leaves it set (Requests that
meet), so no plane leaves its fault state at that clear.

A timeout in the lowering clamp takes the lowering's target as the
acknowledged VID although no request went out, so the rail can still be at
the old VID. A later raise to a VID between the two then lowers the rail
without the clamp's wait for settled cores. Every core has been asked for
at most the target's ceiling since the clamp began, but a core whose clock
generator has not settled by then can still run at its older ratio.

The sequencer's internal steps have these latencies. A cycle c is the first
in which a port or register shows its new value.

============================================================  ==========  ==========
Step                                                          Small       Large
============================================================  ==========  ==========
desired ratio on ``m_clk_ratio`` at c to the plane need       c + 1       c + 2
plane need to the need VID used at a tick                     + 1         + 1
need VID above the acknowledged VID in idle to ``m_vr_vid``   + 1         + 1
hold expiry at tick T to the ceiling register                 T + 2       T + 2
abandon seen at A to the ceiling register                     A + 2       A + 2
synchronized acknowledge high at a to the ceiling register    a + 2       a + 2
table commit in cycle C to the ceiling register               C + 3       C + 3
table commit in cycle C to the need VID                       C + 3       C + 3
lowering from tick T to ``m_vr_vid`` and ``m_vr_req``,        T+6, T+7    T+6, T+7
ceiling register falls
the same, ceiling register keeps its value                    T+4, T+5    T+4, T+5
============================================================  ==========  ==========

The ceiling register reaches ``m_clk_ratio`` two cycles later. The lowering
rows are for a plane whose cores stay settled at ratios at or below the new
ceiling.

The sequencer looks the plane need up in the accepted table when the need
reaches it. From cycle C + 3 on, the need VID therefore comes from the new
table, also for a desired ratio that was on ``m_clk_ratio`` before the commit,
and a raise or lowering is made for that need VID as for any other.

Power estimate
~~~~~~~~~~~~~~

Power is estimated once per tick. A tick window holds the cycles after one
tick up to and including the cycle of the next tick, and the activity present
at the port in each of those cycles belongs to it, so no increment is lost or
counted twice.

* Dynamic power of window n: D = sum over its cycles and every core of
  ``w0*a0 + w1*a1 + w2*a2 + w3*a3``, with ``wk`` from ``PWR_WEIGHT`` and ``ak``
  the core's activity class k. The dynamic term is ``D >> 8``.
* Leakage of plane z is interpolated from ``LEAK_TABLE`` on an 8 by 8 grid.
  Entry ``8*v + t`` is grid row v (VID) and column t (temperature). With
  ``x = max(0, T - TEMP_BASE)``, the column is ``min(7, x >> TEMP_SHIFT)`` and
  the fraction ``x mod 2^TEMP_SHIFT``, or 0 in column 7. The row and its
  fraction come the same way from the plane's acknowledged VID with
  ``VID_BASE`` and ``VID_SHIFT``. The next column and row are clamped at 7.
  With a, b at (v, t), (v, t+1) and c, d at (v+1, t), (v+1, t+1):
  ``r0 = a + (((b - a) * ft) >>> TEMP_SHIFT)``,
  ``r1 = c + (((d - c) * ft) >>> TEMP_SHIFT)`` and
  ``leak = r0 + (((r1 - r0) * fv) >>> VID_SHIFT)``, in signed arithmetic with
  shifts that round towards minus infinity. T is the zone maximum of zone z, or
  1023 when the zone has no valid sensor.
* Leakage is computed from the temperature and VID sampled at the tick that
  opens window n, and is 0 for the first window after reset. The temperature
  of zone z is ``ZONE_MAX[z]`` as a read in the tick cycle returns it.
  ``ZONE_MAX`` follows the sensors' threshold compare stage, which
  ``SENSOR_VALUE`` shows, by one cycle, and ``CHIP_MAX`` by two.
* Chip power of window n: ``P = min(2^24 - 1, (D >> 8) + sum of leak over
  planes)``. The first window starts in the first cycle after reset.
* A commit at a tick loads the active copies at the end of the tick cycle,
  which is the last cycle of the window that the tick closes. Each cycle's
  activity is weighted with the ``PWR_WEIGHT`` active in that cycle, and the
  averages of a window use the shifts active in its last cycle, so new
  weights and shifts apply from the next window on. The leakage pass runs
  after the tick, so the window that the tick opens uses the ``LEAK_GRID``
  and ``LEAK_TABLE`` that the commit loads.
* The estimate is exact for ``TICK_CYCLES`` of 16 or more. A shorter tick is
  outside the specified range of the power path. The control loops drop a
  tick that comes 40 or fewer cycles after the last tick they took, so at
  ``TICK_CYCLES`` of 21 to 40 they take every second tick, and at 16 to 20
  every third.
* The averages hold 8 fraction bits: ``S = S + (((P << 8) - S) >>> SHORT_SHIFT)``
  and ``L = L + (((P << 8) - L) >>> LONG_SHIFT)``, both 0 after reset.
  ``PWR_SHORT`` and ``PWR_LONG`` show ``S >> 8`` and ``L >> 8`` of window n
  from cycle T + 9, T being the cycle of the tick that closes window n. The
  bound is cycle T + 15.

Control loops
~~~~~~~~~~~~~

The three PI loops work in budget units, the sum of per-core ratios. The
floor budget F is the sum over cores of ``max(MIN, R0)``, where R0 is the ratio
of accepted V-F point 0, and the ceiling budget C is the sum over cores of
``max(MAX, max(MIN, R0))``.

* The burst loop runs at every tick that the loops take, the sustained and
  temperature loops at every such tick that is also an interval boundary.
  All run on the averages of the window that the tick closes. The budget is
  reported 40 cycles after the tick, and the integrators are updated by
  cycle 42.
* The sustained and temperature loops are specified for ``TICK_CYCLES`` of
  41 or more. Below that they run only at interval boundaries that fall on
  ticks the loops take, which can be none.
* Errors, each saturated to a signed 16-bit value:
  sustained ``PL_SUSTAINED - PWR_LONG``, burst power error ``ep = PL_BURST -
  Sp`` and temperature ``TEMP_TARGET - CHIP_MAX`` (1023 when no sensor is
  valid), with ``CHIP_MAX`` as a read in the tick cycle returns it. Sp is
  the short average predicted one tick ahead, ``max(0, 2*PWR_SHORT -
  previous PWR_SHORT)``, where the previous value is that of the power
  estimate's previous tick, whether the loops took that tick or not.
* The burst loop works on its error in budget units. The power per unit
  of enabled ratio is that of the short average, ``D / (E / N)`` with
  ``D = S - Lk``, where E and N are those of the headroom limit below, S
  is ``PWR_SHORT`` after the tick and Lk the window's leakage sum. The
  magnitude ``E * |ep| / (D * N)`` is rounded to the nearest integer, a
  half upwards: ``eb = sgn(ep) * min(2^15 - 1, floor((2 * E * |ep| + D *
  N) / (2 * D * N)))``. eb is 0 when ep is 0. When D is 0 or less, or E is
  0, there is no power per unit, and eb is ``2^15 - 1`` for a positive ep
  and 0 for a negative one, so the loop rises towards C as H does, or
  holds, because a lower budget cannot cut a power that no enabled ratio
  draws. The sustained and temperature loops use their errors as they are.
* A loop with gains KP and KI (unsigned, 8 fraction bits), error e (eb for
  the burst loop) and integrator I (signed, 8 fraction bits) computes
  ``p = KP * e`` and the output
  ``u = clamp((I + p) >>> 8, F, C)``, then ``I = clamp(I + KI * e, F << 8,
  C << 8)``.
* The burst loop's output is ``Ob = min(u, H)``, with H the headroom limit
  defined below. Ob is the output that forms B and that is compared with B
  for the floor rule. Only the tracking rule compares u, the PI output before
  the headroom limit, with B. The unclamped output of the burst loop is its
  PI value ``(I + p) >>> 8``, so a headroom limit below F alone raises no
  floor flag.
* The chip budget B is the lowest output of the enabled loops (``LOOP_EN``
  bit 0 sustained, 1 burst, 2 temperature), using each loop's latest output,
  or C when no loop is enabled.
* Tracking anti-windup: after B is formed, a loop that ran at this tick and
  whose output is above B, or any that ran while the applied sum A (the sum of
  every core's ``m_clk_ratio`` at the tick) plus ``LOOP_MARGIN`` is below B,
  sets ``I = clamp(((X + LOOP_MARGIN) << 8) - p + KI * e, F << 8, C << 8)``
  in place of the plain integration, where X is B when only the first holds, A
  when only the second holds, and the lower of the two when both do. Throttle
  events replace A by the usable sum A* and scale the gains of an error that
  asks for more (Hold during throttle events). Tracking
  moves the integrator to the operating point and still integrates this run's
  error, so a tracking loop whose error asks for less takes over within a few
  runs. Without the ``KI * e`` term its output would stay at X plus the margin
  for as long as its error is steady.
* When only the first condition holds for the burst loop, it tracks with a
  margin of ``min(LOOP_MARGIN, H - B)``, that is to ``min(B + LOOP_MARGIN,
  H)``. The margin is 0 while its own headroom limit holds it at B, a tie
  with another loop's output included, and grows by one for every unit of H
  above B up to ``LOOP_MARGIN``, so the next budget moves by at most one
  unit for a unit of H. Its PI output then stays at the tracked value once
  H stops binding, unless the integrator's clamp to F or C moved the tracked
  value away from it.
* A disabled loop holds ``I = C << 8`` and its output at C. Whether a loop
  is disabled is a setting of the run, so the integrator of a loop whose
  ``LOOP_EN`` bit is cleared and set again by commits between two runs is
  not reset to C.
* When an enabled loop whose output equals B has an unclamped output below F,
  the budget stays at F, ``STATUS.POWER_FLOOR`` is set and an event is logged,
  at every run in which this holds.
* A loop run takes every setting that it uses as it is active in the cycle
  after its own tick, a commit at that tick included, and keeps it until its
  integrators are updated in cycle 42: ``LOOP_EN``, ``PL_SUSTAINED``, ``PL_BURST``, ``SHORT_SHIFT``,
  ``TEMP_TARGET``, ``KP``, ``KI``, ``LOOP_MARGIN``, and F and C, which come
  from every core's ``MIN`` and ``MAX`` and from R0. A commit at a tick that
  the loops drop therefore changes nothing in the run in progress, and acts
  from the next tick that the loops take. This holds over the specified
  range of ``TICK_CYCLES``, 16 or more for the burst loop and 41 or more
  for the sustained and temperature loops. The hold's residual is not a
  setting of a run. It moves at every tick of the power estimate with the
  ``LONG_SHIFT`` of its window (Hold during throttle events), and a run uses
  the residual d of its own tick, after that tick's update, as it uses the
  tick's A* and U.
* ``CHIP_BUDGET`` shows B.
* Because the tracking value is clamped to F, a loop that tracks while the
  applied sum A is below F (for example while the software caps hold every
  core at a low ratio) keeps B at F plus its proportional term, above A plus
  the margin. The integrator still does not wind up.

Settling of the power limit
^^^^^^^^^^^^^^^^^^^^^^^^^^^

After a workload step, ``PWR_LONG`` settles within 2% of ``PL_SUSTAINED``
inside 50 intervals. The target is specified under these conditions, on
both builds:

* ``TICK_CYCLES`` 425, ``INTERVAL_TICKS`` 1, ``SHORT_SHIFT`` 4,
  ``LONG_SHIFT`` 4, ``LOOP_EN`` with the sustained and burst loops,
  ``ALLOC_EN`` set, sustained KP 600 and KI 192, burst KP 480 and KI 32,
  and ``PL_SUSTAINED``, ``PL_BURST`` and ``LOOP_MARGIN`` of 250, 300 and 1
  times ``NUM_CORES``.
* A V-F table with point i at ratio ``16 + floor(239 * i / 15)`` and VID
  0x40, so no plane changes voltage, R0 is 16 and R15 255. ``DWELL`` 4,
  ``HYST`` 0 and every ``PWR_WEIGHT`` 16. Every other register keeps its
  reset value, so F and C are 16 and 255 times ``NUM_CORES`` and no other
  source throttles.
* ``LEAK_GRID`` with ``TEMP_BASE`` 160, ``TEMP_SHIFT`` 6, ``VID_BASE`` 0 and
  ``VID_SHIFT`` 5, and ``LEAK_TABLE`` entry ``8v + t`` at ``2 * (4 + 3t +
  v)`` times the number of cores per plane.
* The workload at level s gives every core a demand per activity class of
  s times (8, 6, 4, 2), rounded to the nearest integer and limited to 15.
  In every cycle in which its ``core_clk_en`` is high, a core's activity of
  a class is its demand times ``m_clk_ratio / 255``, with the remainder
  carried to the next cycle, and it is 0 in the other cycles.
* The thermal plant makes each zone a first-order RC section above 40 C,
  with 0.5 C/W and a time constant of 4,000 cycles. At every tick it is
  driven with 0.08 W for every unit of the window's dynamic term that the
  zone's cores drew, divided by the number of cores in the zone. Every
  sensor reports its zone's temperature once a tick, near the middle of the
  window. No zone reaches ``THERM_T0``.
* The workload stays at level 0 for 16 ticks and then steps to the levels
  1.0, 1.6, 0.8, 2.0 and 1.2, each step 100 cycles after a tick and each
  level held for 60 intervals. Every level draws more than ``PL_SUSTAINED``
  at C.
* Settling is counted in intervals from the first tick after the step, on
  ``PWR_LONG`` as read after each tick. It settles at the first interval
  after which it stays within 2% of ``PL_SUSTAINED`` until the next step.

Loop quantization
^^^^^^^^^^^^^^^^^

The double-precision copy of the loops runs the same averages, leakage,
errors, headroom limit, PI updates, tracking and budget rule in real
arithmetic, with no truncation and a real budget. The chip budget and the
long average of the fixed-point loops stay within 1% of the copy's, in
percent of the copy's value (the long average once that is 1 or more),
under these conditions in the small build:

* The settings, V-F table and leakage of the settling conditions above,
  with one loop enabled at a time, first the sustained and then the burst
  loop.
* Each copy closes its own loop on the same plant. The dynamic term of a
  window is the level's power per ratio unit times the applied sum, E is
  the applied sum times 425 and N is 425. The power per ratio unit of level
  s is ``16 * 425 * W / (256 * 255)``, where W is the sum of the level's
  four rounded demands, here not limited to 15. The applied sum of the fixed-point loops is the sum of the allocator's
  caps for their last budget, and that of the copy is its own last budget.
  At the n-th tick of a level every zone reads ``200 + (3n mod 97)`` and
  every plane's VID is 0x40.
* Both copies start from reset with the applied sum at C and run the
  levels 0.2, 1.0, 1.6, 0.8, 2.0 and 1.2 of the workload, 120 ticks each.
* The copy then runs beside the design in the closed loop of the settling
  conditions, with both loops enabled, on the design's own windows. It is
  started from the fixed-point state after 4 ticks at level 0.5, and the
  levels 1.0, 1.6, 0.8, 2.0 and 1.2 follow for 25 ticks each. There only
  the long average is compared.

Hold during throttle events
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tracking to the applied sum is meant for cores that cannot use their power
caps because of their own limits: ``MAX``, the software caps, the top of
the V-F table, their plane's sustained current cap and the current peak
of a plane whose telemetry is stale. A throttle event that holds cores
down must neither pull the
loops to the throttled sum nor let them wind up on the power that the held
cores do not draw. Before this rule, a PROCHOT_N pulse of a few
microseconds spanning the sustained loop's run at ``INTERVAL_TICKS`` 1,000
pulled its integrator to the throttled sum, and the loop reported about F
for the next interval with an error near 0.

The throttle events are heavy droop, PROCHOT, VRHOT, thermal, THERMTRIP,
the power brake, in force or ramping, and the current peak in force by the
peak state, the sources of Sources and caps other than the power cap, the
software caps, the sustained current cap, the current peak in force by the
stale flag alone and the ceiling. A core's own cap is the lowest of its
power cap (255 while the power source is not active), its ``SW_CAP``
ratio, the ratio of accepted point 15, its plane's sustained current cap
(255 while the source "current" is not in force) and
``CAP_CURRENT.RATIO`` while its plane's current peak is in force by the
stale flag alone. Its own duty is its ``SW_CAP`` duty, or the lower of
that and ``CAP_CURRENT.DUTY`` while the same holds. Each core keeps an
event hold bit h, registered with ``m_clk_ratio`` and 0 after reset:

* The core is held by an event in a cycle when the lowest ratio cap of its
  active events is below its own cap, or the lowest duty cap of its active
  events is below its own duty. Both are taken from the same
  registered caps as the target T behind that cycle's ``m_clk_ratio``, so h
  is set in the cycle in which ``m_clk_ratio`` first shows the event's cap,
  and stays set while the event holds the core.
* Once no event holds it, h stays set until the core has caught up. h of
  cycle c is cleared when all of these hold for D, DD and ``m_clk_ratio``
  of cycle c and for the targets T and TD of cycle c - 1 behind them: T
  does not count towards a raise of D (T is at or below D, or above it by
  less than ``HYST`` and below 255), TD is at or below DD, and the applied
  ratio equals D or the plane's ceiling cannot rise. A core held by an
  event in cycle c keeps h set, whatever the catch-up test gives.
* The plane's ceiling cannot rise when it is at or above the ratio of
  accepted point 15, or when the plane is in its fault state. The
  sequencer registers this flag with its ceiling register, and the point
  15 ratio of the own cap with it, all from the table that the ceiling
  register uses, so a table commit in cycle C changes them at C + 3. The
  fault term is taken from the state that the same edge enters, so the
  flag is set from the edge at which the plane enters its fault state, and
  the plane counts as caught up from there. The flag acts on h as the
  ceiling register acts on ``m_clk_ratio``, two cycles later.

Each core also keeps a window bit w, set in every cycle in which h is
set and cleared in the cycle after each tick of the power estimate, so w in
the cycle of a tick says whether h was set in any cycle of the window that
the tick closes. At every tick of the power estimate, two sums over the
cores are taken from the cycle of the tick, the cycle whose
``m_clk_ratio`` forms A:

* The usable sum A* counts a core with h clear at its ``m_clk_ratio`` and a
  core with h set at its own cap, the ratio it would run at without the
  event. The tracking rule compares A* plus ``LOOP_MARGIN`` with B and
  tracks to A* in place of A. Without events A* equals A.
* U is the number of cores with w clear, out of N, the number of cores, so
  a core counts as held for the whole window in which its h cleared.

The loops that run after a tick use its A* and U. After an event the long
average still shows the power that the held cores did not draw, for
several time constants of the average, so the sustained loop would answer a
dip that the event caused. It therefore keeps the event's residual d in the
long average, in units of ``PWR_LONG`` with 8 fraction bits like the
average, and a reference Lr. Both are updated at every tick of the power
estimate, whether the loops take it or not and whatever ``LOOP_EN`` holds,
with the ``LONG_SHIFT`` k that formed that window's averages (the shift
active in the tick's cycle, before a commit at the tick):

* With U equal to N: ``d = d - ((d + 2^k - 1) >> k)``, the decay of the
  average, and then ``Lr = min(2^32 - 1, (PWR_LONG << 8) + d)``.
* With U below N: Lr holds, and ``d = max(0, Lr - (PWR_LONG << 8))``.
* Both are 32-bit unsigned values, 0 after reset.

In a run, an error e above 0 (one that asks for more) is replaced by e'
in the ``KI * e`` term of the plain update and of the tracking update. The
proportional term is ``KP * e'`` while U is N. While U is below N, the
proportional term of an error above 0 is the loop's proportional term of
its last run with U equal to N (0 after reset and while the loop is
disabled), in the output, the floor rule and the tracking update alike. An
error of 0 or below is used as it is, with ``KP * e``, and B and the clamps
are unchanged.

A loop whose output is above B holds its integrator at B plus the margin
less its proportional term, so any fall of that term during an event would
drop its output below B and pull every loop down with it. The burst loop's
error in budget units falls with E while the cores are held, although the
power error grows, so its proportional term is held as well, not only
scaled. An error that asks for less still cuts at once.

* Burst and temperature loops: ``e' = (e * U + N / 2) >> log2(N)``, so an
  upward error acts only with the unheld share of the cores.
* Sustained loop: with ``e1 = max(0, e - (d >> 8))``, the error that the
  event did not cause (formed in 25 signed bits, so it fits in 16), e' is
  e1 while U is N, and ``e1 + (((e - e1) * U + N / 2) >> log2(N))`` while U
  is below N. During an event the unheld cores take up the share of the
  dip that they can, and the error that was there before the event still
  acts in full. Once every core has caught up, only e1 acts, and d decays
  with the average.

Without events U is N and d is 0, so e' is e. A chip-wide event (PROCHOT,
THERMTRIP, or a thermal cap on every zone) makes U 0, so no loop integrates
the power that the held cores do not draw, and after it the sustained loop
answers only what the event did not cause. The burst loop needs no
residual, because its headroom limit computes the budget that lands the
short average on ``PL_BURST`` from the short average as it is, and the
temperature loop's error is the die's real temperature. An event on one
plane of eight scales the upward error of the burst and temperature loops,
and the dip part of the sustained loop's, by 7/8, so the other planes take
up the budget, and a single held core changes them by one part in N.

A DVFS raise that spans a run belongs to the event when it follows one:
after an event that lasted longer than ``DVFS_HOLD``, the planes have
lowered their voltage, D rises before the ceiling on release, and h stays
set through the raise until the ceiling reaches D. A raise that follows a
budget increase, with no event, leaves h clear, and the tracking rule keeps
the budget within ``LOOP_MARGIN`` and one integral step of what the cores
run at, as before. A plane in its fault state or at the top point
counts as caught up, so a core whose ceiling no raise will lift never keeps
h set.

A commit at a tick gives the loops the new configuration, while h, w, A*,
U and the residual of that tick were formed with the caps and the
``LONG_SHIFT`` before the commit. A regulator acknowledge that stays high
with no request holds a raise back for at most ``DVFS_TIMEOUT`` ticks
(Voltage sequencing, Waits for a low acknowledge). Until then the cores of
such a plane keep h set, and the upward errors stay scaled by their share.
At the limit the plane enters its fault state, counts as caught up, and its
cores' h clears. THERMTRIP holds
every core until reset, so after a trip U is 0. After reset the external
PROCHOT state is asserted through the release-blanking window, and its
duty cap holds every core like any other PROCHOT assertion, so the first
runs see U of 0 until every core has caught up. While an event lasts, Lr
holds, so d also takes in a fall of the long average that a workload step
causes during the event, and the sustained loop answers such a step with
the unheld share of its integral gain until the event ends. The power
brake holds every core as PROCHOT does, and through its ramp a core stays
held while the brake's ratio cap is below its own cap or the brake's duty
cap below its own duty.

Budget across an event
^^^^^^^^^^^^^^^^^^^^^^

The budget reported by the first loop run whose tick comes after an
event's release at the pin is within 2% of C of the budget reported by the
last run whose tick came before its assertion at the pin. At
``INTERVAL_TICKS`` 1, ``PWR_LONG`` is within 2% of ``PL_SUSTAINED`` at every
interval from at most 50 intervals after the release, and at
``INTERVAL_TICKS`` 1,000 at every tick from the 64th to the 200th after it.
The band starts late there because the event takes its own power out of the
long average, and at ``LONG_SHIFT`` 4 only (15/16)^64, 1.6%, of that dip is
left after 64 ticks. Both targets are specified under these conditions, on
both builds:

* The settings, V-F table, leakage, workload and thermal plant of the
  settling conditions (Control loops, Settling of the power limit), at a
  steady workload level of 1.6, once ``PWR_LONG`` has been within 2% of
  ``PL_SUSTAINED`` at 10 consecutive intervals at ``INTERVAL_TICKS`` 1.
* One event holds cores for three ticks, centred on a tick at which the
  sustained loop runs. At ``INTERVAL_TICKS`` 1,000 that value is committed
  once the loop has settled at 1, and the centre tick is the first boundary
  after the commit.
* The event is one of these, with the cap of its source at ratio 16, the
  ratio of accepted point 0, and duty 16:

  - The other socket drives PROCHOT_N low from 637 cycles before to 637
    cycles after the centre tick, with ``PIN_CTRL`` and
    ``PROCHOT_FILTER`` at their reset values.
  - ``vrhot_n_i[0]`` is low over the same cycles, with ``VRHOT_FILTER`` at
    its reset value.
  - The sensors of zone 0 report code 390, between ``THERM_T0`` and
    ``THERM_T1``, in the windows that close at the tick before the centre
    tick, at the centre tick and at the tick after it. The event is
    asserted and released at the pin with the first warm and the first
    cool report.

Headroom limit
~~~~~~~~~~~~~~

At every tick the burst loop also computes the budget at which the next
window's power brings the short average to ``PL_BURST``, from the power per
unit of enabled ratio in the window that the tick closes. The PI loop then
trims below it. The window is that of the power estimate, and the same E
and N take the burst error into budget units.

* ``E`` is the sum, over the cycles of the window, of the ``m_clk_ratio`` of
  every core whose ``core_clk_en`` is high in that cycle, and ``N`` is the
  number of cycles in the window. Both restart at every tick of the power
  estimate, including a tick that the loops drop.
* Leakage does not scale with the ratio, so it is taken out of both sides.
  ``Pd = min(2^24 - 1, D >> 8)`` is the window's dynamic term and ``Lk`` the
  sum of its leakage over the planes, as in the power estimate.
* The allowance is ``Q = min(2^25 - 1, max(0, S + ((PL_BURST - S) <<
  SHORT_SHIFT)))``, where S is ``PWR_SHORT`` after the tick. It is the window
  power that lands the next short average on ``PL_BURST``.
* The unclamped headroom is ``Hq = floor((E * max(0, Q - Lk)) / (Pd * N))``
  and ``H = min(C, max(F, Hq))``. When Pd or E is 0, H is C.
* ``SHORT_SHIFT`` and ``PL_BURST`` are those the loops use (active after the
  tick). H is computed at every tick, and applies only while the burst loop is
  enabled. F and C change only in the first few cycles after a commit at a
  tick, when the accepted table is replaced, so every clamp of a run, that of
  H included, uses the same F and C.
* The next window's leakage is taken to equal that of the window that
  closes. A change of leakage between the two adds at most its size divided
  by ``2^SHORT_SHIFT`` to the next short average.

With only the burst loop enabled, ``TICK_CYCLES`` of 425, the burst gains at
most KP 240 and KI 16, ``PL_BURST`` from 8,000 to 30,000, a flat
``LEAK_TABLE``, and a constant workload whose dynamic power at C is at least
``PL_BURST`` and whose unconstrained power is above it, the budget settles
at every accepted ``SHORT_SHIFT`` (4 to 7) on both builds. From 16 times
``2^SHORT_SHIFT`` ticks after the last workload step, two consecutive
budgets differ by at most 2% of C. From then on, while ``PL_BURST`` is above
the power of the floor budget, every budget is also above F and below C.

Burst limit
~~~~~~~~~~~

The short average exceeds ``PL_BURST`` only by what the cores draw before the
budget reaches them. From the tick that closes a window, the budget is
reported after 40 cycles, the allocator run that starts at the report
changes the power caps 187 cycles later in the large build and 89 in the
small build, and the new caps reach ``m_clk_ratio`` 3 cycles after that, 230
and 132 cycles after the tick (Budget allocation). The cores therefore keep
their old ratios for at most the first L cycles of every window, with L = 231
(large) and 133 (small), a fraction f = L / ``TICK_CYCLES`` of the window
(0.54 and 0.31 at 425 cycles). A commit at the tick does not lengthen L,
because the allocator run that it needs is the one that starts at the
report. The headroom limit and the burst bound are specified
only for ``TICK_CYCLES`` above L, because a budget that lands after the next
window has begun leaves the limit no stable point.

With a = ``2^SHORT_SHIFT``, the unconstrained power Pu of the step and
``PL_BURST`` taken as 1, two terms bound the overshoot:

* The window in which a step comes is not controlled. From a steady short
  average S0 it leaves ``S0 + (Pu - S0) / a`` at the tick that closes it. From
  idle (S0 taken as 0) this exceeds the limit by ``max(0, Pu / a - 1)``, which
  is 0 for every step below, and from the limit (S0 = 1) by ``(Pu - 1) / a``.
* Every later window still starts at the previous budget for the fraction f.
  From idle the headroom limit binds first with the average below the limit,
  so the allowance is at least 1 and the next window exceeds it by at most
  ``f (Pu - 1) / a``. From the limit the first window has already overshot,
  the allowance drops to ``1 - (a - 1)(Pu - 1) / a``, and the next average
  exceeds the limit by ``f (2 - 1/a)(Pu - 1) / a``.

The predicted overshoot is the larger of the two, in percent of
``PL_BURST``, with leakage the same in every window:

===============  ===  ============================  ============================  ============  ============
``SHORT_SHIFT``  a    idle to 1.25, 1.5, 2 (large)  idle to 1.25, 1.5, 2 (small)  +25% (large)  +25% (small)
===============  ===  ============================  ============================  ============  ============
3                8    1.7, 3.4, 6.8                 1.0, 2.0, 3.9                 3.2           3.1
4                16   0.8, 1.7, 3.4                 0.5, 1.0, 2.0                 1.6           1.6
5                32   0.4, 0.8, 1.7                 0.2, 0.5, 1.0                 0.8           0.8
6                64   0.2, 0.4, 0.8                 0.1, 0.2, 0.5                 0.4           0.4
7                128  0.1, 0.2, 0.4                 0.1, 0.1, 0.2                 0.2           0.2
===============  ===  ============================  ============================  ============  ============

``SHORT_SHIFT`` accepts 4 to 7 (windows of 16 to 128 ticks) on both builds,
and the field rules clamp a write outside this range. The ends come from
the budget's latency and the arithmetic of the headroom limit:

* At 3 and below, the lag of L cycles in each window is too large against
  the window. In the large build a step from idle to twice the limit is
  predicted at 6.8% at 3, and from the limit one uncontrolled window at
  1.25 times it raises a 4-tick average by 6.25% and a 2-tick average by
  12.5%. ``SHORT_SHIFT`` of 0 follows the window power itself. One range
  serves both builds, although the small build's prediction at 3 is 3.9%.
* At 8 and above, one unit of ``PWR_SHORT`` moves the allowance Q by
  ``a - 1`` and H by ``(a - 1) / Pd`` of the budget that drew Pd. With the
  dynamic power at C as low as ``PL_BURST`` and ``PL_BURST`` as low as
  8,000, that is 3.2% of C at 8, above the 2% of the settling rule, and
  1.6% at 7. Q is at most ``PL_BURST * a``, 3.84 million at 30,000 and a
  of 128, far below its saturation at ``2^25 - 1``, and the shifted
  difference is formed in 40 bits, so neither limits the range.

The 5% bound on the short average is specified for every accepted
``SHORT_SHIFT`` (4 to 7), under these conditions on both builds:

* From a steady idle (every core's activity 0 for at least ``4 * a`` ticks),
  a step to every core busy at its maximum ratio, with unconstrained power of
  1.25, 1.5 and 2 times ``PL_BURST``.
* While the burst loop holds the short average at the limit, an activity
  step that raises every core's power by 25%.
* The step at the limit comes once the budget has settled, 16 times a ticks
  after a step from idle to 1.5 times ``PL_BURST``.
* The step from idle to 2 times ``PL_BURST`` once more, with a commit at the
  tick that closes the window in which the step comes. Before the commit
  ``PL_BURST`` is 1.5 times its value and the ``MAX`` of the highest-numbered
  core is 128, and the commit sets ``PL_BURST`` to its value and that
  ``MAX`` to 255. The report of that tick is the first that sees the step,
  and its caps reach the cores within L cycles with the commit's own
  allocator run, so the table's figure for the step holds.
* ``LONG_SHIFT`` of ``SHORT_SHIFT + 3``, only the burst loop enabled, with
  KP 240 and KI 16, ``ALLOC_EN`` set, ``LOOP_MARGIN`` 0, ``TICK_CYCLES`` 425,
  ``PL_BURST`` from 8,000 to 30,000, a flat ``LEAK_TABLE`` (every entry
  equal) whose chip leakage is at most half of ``PL_BURST``, no other source
  throttling, and the overshoot taken from the step until ``32 * a`` ticks
  after it.

Firmware can set the other fields of these conditions outside them, and the
register file does not clamp them. The bound is then not specified and does
not hold in general:

* Burst gains other than KP 240 and KI 16 for the bound, or above them for
  the settling rule. Neither is worked out there.
* ``TICK_CYCLES`` at or below L (231 in the large build, 133 in the small
  build), where the budget lands after the next window has begun, and any
  tick other than 425, for which the table above is not worked out.
* A chip leakage above half of ``PL_BURST``, a leakage table that is not
  flat, and ``PL_BURST`` outside 8,000 to 30,000.

Budget allocation
~~~~~~~~~~~~~~~~~

While ``ALLOC_EN`` is clear every core's power cap is 255. When it is set,
the allocator turns the chip budget B into a ratio per core.

* Per core: ``floor = max(MIN, R0)``, ``cap = max(floor, min(max(MAX,
  floor), SW_CAP ratio, R15, current cap))`` and ``head = cap - floor``.
  R15 is the ratio of accepted point 15, taken from the table that gives
  the run its R0. The current cap of the core's plane is the lower of u
  while the source "current" is in force and ``CAP_CURRENT.RATIO`` while
  the plane's current peak is in force by the stale flag alone, each 255
  otherwise, as the run read it. Without the lower terms the allocator would give capped
  cores a share that they cannot use, the loops would track the applied
  sum down, and every other plane would follow the capped one. The remainder R is B less the sum of floors. With R at
  or below 0 every core gets its floor.
* Classes are served from 3 down to 0. A class whose total headroom fits in R
  gives every core its cap, and R loses that headroom. The first class that
  does not fit is water-filled: L is the largest value from 0 to 4095 for which
  the sum over the class of ``share = min(head, (L * WEIGHT) >> 4)`` fits in R,
  found by successive approximation from the top bit. The units that R still
  holds are given one each to the cores of the class whose share is below their
  head, lowest core number first. Each core of the class gets
  ``floor + share + extra``, and every lower class gets its floor.
* Leftover units beyond the number of cores that can take one stay unused.

Runs start at the budget reports of the loops, which come 40 cycles after
every tick that the loops take (Control loops). A report starts a run in its
own cycle when the reported budget differs from that of the last run (or no
run has been made since reset), when the current cap of some plane in the
report cycle differs from the one that the last run read, or when a commit
has come since the last report. The run takes the reported budget and
reads the active configuration from the next cycle on. It reads every
plane's current cap once, in the cycle after its start, and keeps those
caps to its end. It is in progress for the 186 cycles
(large) or 88 cycles (small) after its start, and every core's power cap
changes in the cycle after the last of them, 187 (large) or 89 (small)
cycles after the start, all in the same cycle. The caps reach
``m_clk_ratio`` 3 cycles later, 230 (large) or 132 (small) cycles after the
tick, within the latency L of Burst limit.

Commits come only at interval boundaries, which are ticks, and a commit
starts no run of its own:

* A commit at a tick that the loops take gives one run, which starts at
  that tick's own report with the new configuration and the budget that the
  loops formed with it. Its caps reach ``m_clk_ratio`` 230 (large) or 132
  (small) cycles after the tick.
* A commit at a tick that the loops drop (40 or fewer cycles after the last
  taken tick) gives one run, which starts at the report of the loops' run in
  progress, 0 to 39 cycles after the commit, with the new configuration and
  that report's budget. A report in the commit cycle counts, and its run
  starts in the next cycle, once the commit's ``ALLOC_EN`` and configuration
  are active. The caps reach ``m_clk_ratio`` within 231 (large) or 133
  (small) cycles of the commit's tick.
* The loop run that a commit at a dropped tick crosses keeps the settings
  of its own tick throughout (Control loops), so its report is the budget
  that the configuration before the commit gives. The run of the commit
  applies that budget with the new per-core limits, so every core's cap
  still lies between its new floor and its new cap, and the next taken tick
  reports a budget formed with the new configuration.
* A commit during a run discards it, and the caps keep their values until
  the commit's run ends. A budget that waits for the end of the discarded
  run is dropped, because the commit's run takes the next report. Commits
  that follow each other more closely than 231 (large) or 133 (small) cycles
  can discard every run, so the caps of a commit are bounded only when no
  further commit comes within that time. At ``TICK_CYCLES`` of 231 (large)
  or 133 (small) and more, every commit is bounded.
* Several commits before one report give one run, with the latest
  configuration.
* Clearing ``ALLOC_EN`` sets every power cap to 255 from the cycle after the
  commit cycle and discards a run in progress, and no run starts while it is
  clear. A commit that sets it gives one run as above, and the caps stay at
  255 until that run ends.
* The ratio of accepted V-F point 0 changes only through a commit that
  loads a new table. The run of that commit uses the new ratio, and no other
  run starts for it.

A report that comes while a run is in progress, before its last cycle, and
whose budget differs from that of the run, or in whose cycle a plane's
current cap differs from the one that the run read, sets
``STATUS.ALLOC_OVERRUN``. It
is taken by a run that starts in the last cycle of the current one, with the
budget of the latest report, and reads the current caps in its own next
cycle. A later report before the run's last cycle that equals the running
budget, with every current cap equal to the one that the run read, cancels
the waiting run. A report in the last cycle of a run sets no flag. It starts
the next run in that cycle, with its own budget, when it would start one
with no run in progress, and also, with a run waiting, when it equals the
running budget. ``ALLOC_OVERRUN`` can therefore only be
set by a report that comes fewer than 186 (large) or 88 (small) cycles after
the start of the run in progress. Taken ticks are at least 41 cycles apart,
and ``TICK_CYCLES`` apart when that is more, so the flag is never set at
``TICK_CYCLES`` of 186 (large) or 88 (small) and more, whatever the interval
boundaries at which commits come, and it can be set at every shorter tick.

Telemetry
~~~~~~~~~

Residency counters count cycles. Core n has twelve 48-bit counters: slot k
from 0 to 7 counts the cycles in which cause bit k of the core is set, slot
8 the cycles in which none of the eleven bits is, slot 9 the cycles in
which the brake's bit 8 is set, and slots 10 and 11 the cycles in which
bit 9 (current peak) and bit 10 (current) are set. They count while ``RESIDENCY_EN`` is set and
clear only on reset.

* A read of the low word of slot k, from 0 to 11 (``0x4000 + 128n + 8k``),
  returns bits 31 to 0 and latches bits 47 to 32 for the next read of any
  high word (offset +4). The value is exact for one cycle of the access and
  never lower than a value returned by an earlier read of the same counter.
  Slots 12 to 15 hold no counter. Both their words read 0, and a read of
  them leaves the latch unchanged.
* Events are logged in a 64-entry ring. Entry e is read at ``0x8000 + 16e``:
  +0 the low and +4 the high word of the microsecond count when the entry was
  written, +8 the event code in bits 7 to 0 and the index in bits 23 to 16, and
  +12 reads 0. An entry never written reads 0.
* Each event source (one per event code and index) has a pending bit. Pending
  events are written one per cycle, lowest event code first and then lowest
  index. A source that fires while its bit is pending increments
  ``LOG_DROPPED`` (saturating at 65,535) and sets ``STATUS.EVENT_DROP``.
  While ``LOG_EN`` is clear no event is logged.
* ``LOG_STATUS`` holds the next entry to be written in bits 5 to 0 and, in
  bit 8, whether the ring has wrapped.
* Window reads insert wait states and complete within 8 cycles.
* One high-word latch serves every high-word read. A high-word read before any
  low-word read returns 0.
* ``LOG_EN`` gates the capture of events. Events already pending are still
  written after it clears. A source that fires in the cycle its pending event
  is written counts as dropped. Each source dropped in a cycle adds one to
  ``LOG_DROPPED``.
* The stamp is the microsecond count in the cycle the entry is written, at
  most three cycles after the event when no other event is pending. Sources
  reach the log with latencies of up to three cycles that differ between
  sources, so events that fire within a few cycles of each other can be
  logged out of firing order. While other events are pending, the only bound
  is one write per cycle in code and index order.
* A residency read returns the count of every cycle before one cycle of its
  access, normally its third cycle.
* PROCHOT assert and release events follow ``HW_STATE.PROCHOT_EXT``. No assert
  event follows reset, and the release that ends a blanking window is logged.
* A commit's own event is gated by the ``LOG_EN`` in force before the commit.

The event codes are:

======  ====================  =======================================
Code    Event                 Index
======  ====================  =======================================
0x01    PROCHOT assert        0
0x02    PROCHOT release       0
0x03    PROCHOT drive on      0
0x04    PROCHOT drive off     0
0x05    VRHOT assert          plane
0x06    VRHOT release         plane
0x07    brake assert          0
0x08    brake release         0
0x09    brake ramp end        0
0x10    zone warm             zone
0x11    zone cool             zone
0x12    chip hot on           0
0x13    chip hot off          0
0x14    THERMTRIP             0
0x15    sensor stale          sensor
0x16    sensor low            sensor
0x17    sensor high           sensor
0x20    heavy droop           core
0x30    power floor           0
0x31    allocator overrun     0
0x40    regulator timeout     plane
0x41    V-F table refused     0
0x42    DVFS raise done       plane
0x43    DVFS lowering done    plane
0x50    commit                0
0x60    current peak assert   plane
0x61    current peak release  plane
0x62    current stale         plane
======  ====================  =======================================

The VRHOT assert and release events follow ``HW_STATE.VRHOT``, so a commit
that sets a ``VRHOT_EN`` bit while its plane's filtered state is asserted
logs an assert, and one that clears such a bit logs a release.
