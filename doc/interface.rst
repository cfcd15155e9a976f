.. ============================================================================
.. interface.rst : Violet-PWM interface specification
.. ============================================================================

=====================================
Violet-PWM Interface Specification
=====================================

1 Design
========

Violet-PWM locks the carriers of NPH local half-bridge phases to a master
carrier that is distributed over a daisy chain of modules, and interleaves up
to 32 phases across the chain. A master sends a Manchester-coded SYNC frame on
the link every M carrier periods. The leading edge of the frame marks the
master's carrier zero. Each module timestamps that edge to a fine step,
subtracts the accumulated link delay carried in the frame, and steers its own
reference carrier with a PI loop. Each local phase runs a carrier whose valley
is the reference valley plus an offset, and the gate edges are placed with a
coarse strobe and a fine delay code.

The block runs in one clock domain (``clk_i``, 480 MHz). A coarse step is one
clock cycle (2.083 ns). A fine step is 1/2^FINE_W of a coarse step (65.1 ps at
FINE_W = 5). Between frames only the coarse counter, the link samplers and the
gate edge comparators are clocked.

1.1 Build parameters
--------------------

The build is selected by two macros. The shipped build is NPH = 4 and
FINE_W = 5, and the other values are test builds.

.. table:: Build parameters

   ============  ===========  =========  ==========================================
   Macro         Values       Default    Derived
   ============  ===========  =========  ==========================================
   VP_NPH        1, 4, 8      4          NLEG = 2·NPH gate legs
   VP_FINE_W     4, 5, 6      5          COARSE_W = 32 − FINE_W,
                                         PERIOD_INT_W = 13 + FINE_W
   ============  ===========  =========  ==========================================

1.2 Time
--------

Every time inside the block is a count of fine steps on one free-running local
time base, 32 bits wide at every FINE_W, and two times are compared by their
difference modulo 2^32 read as a signed number. The coarse counter is
COARSE_W bits wide. It reads 0 in the first cycle after reset and advances by
one every cycle. Cycle n is the clock period that begins with the rising edge
at which the coarse counter takes the value n, and the fine time
n·2^FINE_W + f names the instant f fine steps after that edge.

The period word P is PERIOD_INT_W integer bits and 24 fraction bits, in fine
steps per carrier period (42 bits at FINE_W = 5). PERIOD_INT_W allows carrier
periods up to 8,191 cycles, which covers 100 kHz at every FINE_W.

1.3 Clock gating
----------------

Most flops are clocked through clock gates, and a gate is enabled only in the
cycles in which its flops can change. The power target counts the share of
flops that see an enabled clock per cycle. A gated flop counts in a cycle in
which its gate is enabled, and a free-running flop counts in every cycle. The
flops below run on ``clk_i`` in every cycle by their function and are left
out of the count, both from the flops clocked and from the total.

.. table:: Flops outside the enabled-clock count

   ===========================  ==============  ======================================
   Flops                        Unit            Reason
   ===========================  ==============  ======================================
   coarse counter               time base       carrier counter, advances every cycle
   commit and valley lead       carriers        carrier counters, the coarse count
   counters                                     plus a fixed lead
   line synchronizers of the    link receivers  link samplers, sample the line every
   up and down receivers                        cycle
   ===========================  ==============  ======================================

Every other flop is in the count, among them the gate edge comparators and
the fault synchronizers, which run free.

2 Ports
=======

All ports are synchronous to ``clk_i`` except ``rst_ni``, ``up_rx_i``,
``dn_rx_i`` and ``fault_i``. Port widths scale with NPH and FINE_W as listed.
The receiver enables, the line outputs, ``irq_o`` and the gate ports are
driven straight from flops, so they do not glitch between clock edges. The
front ends, the link and an interrupt controller on another clock act on these
levels at any time.

.. table:: Top-level ports of vp_top

   ======================  =====  =================  ===========================================
   Port                    Dir    Width              Description
   ======================  =====  =================  ===========================================
   clk_i                   in     1                  480 MHz clock
   rst_ni                  in     1                  active-low reset, asserted asynchronously,
                                                     released synchronously to clk_i
   test_en_i               in     1                  forces every clock gate open
   paddr_i                 in     12                 APB4 address (byte address)
   psel_i                  in     1                  APB4 select
   penable_i               in     1                  APB4 enable
   pwrite_i                in     1                  APB4 write
   pwdata_i                in     32                 APB4 write data
   pstrb_i                 in     4                  APB4 byte strobes
   pprot_i                 in     3                  APB4 protection, ignored
   prdata_o                out    32                 APB4 read data
   pready_o                out    1                  APB4 ready
   pslverr_o               out    1                  APB4 slave error
   irq_o                   out    1                  level interrupt (section 11)
   s_axis_tvalid_i         in     1                  duty stream valid
   s_axis_tready_o         out    1                  duty stream ready
   s_axis_tdata_i          in     24                 [15:0] duty, [23:16] local phase index
   up_rx_i                 in     1                  upstream line in (asynchronous)
   up_rx_en_o              out    1                  upstream receiver front-end enable
   up_tdc_valid_i          in     1                  upstream TDC report valid
   up_tdc_code_i           in     FINE_W             upstream TDC code
   up_tx_o                 out    1                  upstream line out (calibration responses)
   dn_tx_o                 out    1                  downstream line out (forwarded frames)
   dn_rx_i                 in     1                  downstream line in (asynchronous)
   dn_rx_en_o              out    1                  downstream receiver front-end enable
   dn_tdc_valid_i          in     1                  downstream TDC report valid
   dn_tdc_code_i           in     FINE_W             downstream TDC code
   gate_strobe_o           out    NLEG               delay-line strobe per leg
   gate_fine_o             out    NLEG·FINE_W        fine code per leg, leg l in
                                                     bits [l·FINE_W +: FINE_W]
   gate_level_o            out    NLEG               new gate level per leg
   fault_i                 in     NPH                fault comparator per phase (asynchronous)
   ======================  =====  =================  ===========================================

Leg 2·i is the high side of local phase i and leg 2·i + 1 is its low side.

3 Analog interfaces
===================

3.1 TDC
-------

Each receiver has a TDC that reports every rising transition of its line
while its enable is high. For a rising transition at fine time n·2^FINE_W + c
(inside cycle n), ``tdc_valid_i`` is high in cycle n + TDC_LATENCY and
``tdc_code_i`` holds c in that cycle. TDC_LATENCY is 2. Two reports are
always at least 12 cycles apart because rising transitions are at least two
chips apart. The TDC sends no report while the enable is low.

The line sampler sees the same transition at the clock edge that ends cycle
n, except inside its aperture. A transition within the aperture after the
edge that starts cycle n (code near 0) can be taken at that edge, one cycle
early. A transition within the aperture before the edge that ends cycle n
(code near 2^FINE_W − 1) can be missed there and taken one cycle late. The
receiver pairs the frame's leading edge with the TDC report that lies within
one cycle either way of the nominal relation, and takes both the coarse count
and the code from the TDC side, so the timestamp of a transition at the coarse
wrap is correct to one fine step whichever way the sampler resolves it. The
timestamp is the concatenation of the coarse count of cycle n and the code,
with no adder.

A leading edge that has no TDC report inside the pairing tolerance is counted
in TDC_MISS_CNT, raises TDC_MISS, and its frame is rejected.

3.2 Delay-line cells
--------------------

Each leg drives one delay-line cell through ``gate_strobe_o``,
``gate_fine_o`` and ``gate_level_o``. The cell samples the three at every
rising clock edge. When it samples the strobe high it drives the gate to the
sampled level after a delay of the sampled fine code in fine steps. A gate edge
at fine time t = C·2^FINE_W + f is therefore driven in cycle C − 1 with the
strobe high, fine code f and the new level, and takes effect f fine steps after
the edge that starts cycle C.

At most one edge per leg can be sent per cycle. Every on-time and off-time of
a leg is at least two coarse steps, which the minimum pulse rule of section
10.2 guarantees.

4 Link
======

4.1 Line code
-------------

The link runs at 40 Mb/s, Manchester coded at 80 Mchip/s, so one chip lasts
exactly six cycles of a 480 MHz clock and one bit twelve. Bit 1 is sent as a
high chip followed by a low chip, and bit 0 as a low chip followed by a high
chip. The idle line is low. Every frame begins with bit 1, so its first
rising transition opens the first chip, and this leading edge marks the
sender's carrier zero for SYNC frames. After the last chip the line returns
low. Frames are separated by at least MIN_GAP_BITS = 2 bit times of idle line.

A chip pair with no transition at mid-bit is a code violation. A line that
stays low in the middle of a frame (a truncated frame) is a code violation.

4.2 Frame format
----------------

Each frame is a sequence of fields sent most significant bit first, in the
order of the table below. The field widths are fixed, and the type decides
which payload fields are present.

.. table:: Frame fields

   ==============  ====  =====================  ===============================================
   Field           Bits  Present in             Meaning
   ==============  ====  =====================  ===============================================
   preamble        4     all                    4'b1011
   type            2     all                    0 SYNC, 1 CAL_REQ, 2 CAL_RESP, 3 reserved
   flags           2     all                    SYNC: [1] CORR_VALID, [0] CAL_FOLLOWS.
                                                CAL_RESP: [1] SETTLED, [0] zero.
                                                CAL_REQ: zero. Zero bits are ignored
   sequence        8     all                    SYNC: frame sequence, +1 per frame.
                                                CAL_REQ and CAL_RESP: exchange tag
   active count    6     SYNC                   N in force at this frame's own boundary, 1..32
   command         16    SYNC                   [15] valid, [14] reserved (0), [13:8] new N,
                                                [7:0] apply-at sequence
   correction      24    SYNC, CAL_RESP         SYNC: accumulated hop delay and residence.
                                                CAL_RESP: turnaround. Unsigned, in units of
                                                2^-7 coarse step (16.3 ps)
   CRC             16    all                    CRC-16/CCITT of type through the last payload
                                                field
   ==============  ====  =====================  ===============================================

A SYNC frame is 78 bits (1.95 µs), a CAL_REQ 32 bits and a CAL_RESP 56 bits.

The CRC uses the polynomial x^16 + x^12 + x^5 + 1 (0x1021) with initial value
0xFFFF, no reflection and no final inversion (the check value of the ASCII
string "123456789" is 0x29B1). It is computed over the bits from the first
bit of the type field to the last payload bit, in the order sent, and is sent
most significant bit first.

A frame is malformed if its preamble differs from 4'b1011, its type is 3, or a
SYNC frame carries an active count outside 1..32 or a valid command whose new
N is outside 1..32. A malformed frame is treated like a code violation.

4.3 Receiver
------------

Each receiver passes its line through a two-flop synchronizer, samples it at
six samples per chip and aligns its chip boundaries on the leading edge. It
realigns on every mid-bit transition, which holds the decode over a whole
frame at ±200 ppm between sender and receiver with 200 ps RMS edge jitter.
It decodes the three frame types, checks the CRC and reports each frame once,
at its end, with the leading-edge timestamp. A frame rejected for a code
violation or a malformed field is reported as soon as the fault is decoded. A frame is CRC-valid when its
CRC matches, it has no code violation, it is not malformed and its leading
edge was paired with a TDC report.

The report cycle is set by the mid-bit transitions as the sampler takes them
(section 3.1). Bits are counted from 0 at the leading edge, and m(b) is the
cycle of the mid-bit transition of bit b. For bit 0 the reference m(−1) is the
cycle of the leading edge less 6. The table below gives the cycle in which
the frame is reported, and in parentheses the nominal cycle for a leading edge
in cycle n (the coarse part of its timestamp). A frame rejected for a missing
TDC report or a CRC mismatch is reported like a complete frame.

.. table:: Report cycle

   ========================================================  ===============================
   Frame                                                     Report cycle
   ========================================================  ===============================
   decoded to its last bit B − 1                             m(B − 1) + 6 (n + 12·B)
   no mid-bit transition in bit b, or truncated in bit b     m(b − 1) + 17 (n + 12·b + 11)
   malformed, b as given below                               m(b) + 3 (n + 12·b + 9)
   second chip of bit b equal to its first                   m(b) + 6 (n + 12·b + 12)
   partial frame after the enable rose                       t + 4, t the cycle of the first
                                                             rising transition with the
                                                             enable high in cycle t + 2
   ========================================================  ===============================

For a malformed frame, b is the first preamble bit that differs from 1011, or
the last bit of the type, of the active count or, in a valid command, of the
new N (bit 29).

A mid-bit transition counts when the sampler takes it by cycle m(b − 1) + 14,
and a later one is a code violation.

A frame of B bits decoded to its end is therefore reported in cycle
n + 12·B + k, where k is the number of whole cycles by which m(B − 1) differs
from n + 12·B − 6. The clock offset, the jitter of the two edges and the
sampler aperture set k. At ±200 ppm with 200 ps RMS edge jitter k lies in
−1 .. +1, because k = ±2 needs the two edges to differ by more than five
standard deviations of their jitter. A SYNC frame is then reported 935 to 937
cycles after n, and a CAL_RESP 671 to 673 cycles after n.

The receiver accepts a new leading edge from 21 cycles after the previous
frame's last chip, three cycles before the end of the MIN_GAP_BITS gap, to
absorb sampler slip and jitter. A rising transition that comes sooner makes
it wait for an idle line before it takes a leading edge again, so a frame
that begins sooner is ignored without a report or an error. After a rejected frame it takes a new leading
edge only once the line has been low for 16 cycles. It does not respond to a rising
transition that comes while its enable is low. The line counts as idle once
it has been low for 16 cycles at the receiver's input, counted also while the
enable is low. When the enable rises while the line is not idle, a rising
transition that comes before the line is idle again opens a partial frame.
A partial frame is rejected as a code violation, or as a TDC miss when its
first rising transition has no TDC report. A frame in progress when the enable
falls is abandoned without a report.

The front end needs a wake-up time after its enable rises, which GUARD
covers ahead of a window (section 5.2). A front end that holds its output low
while it wakes up hides the start of a frame in progress, and the receiver
then sees idle line and takes the next rising transition as a leading edge.
When that transition is the frame's own leading edge, delayed by the
wake-up, the frame is decoded with a timestamp that is late by up to the
wake-up time. When it lies inside the frame, the rest is decoded as a frame
of its own. Such a fragment is normally rejected for a code violation, a
malformed field or its CRC, but it is accepted when it happens to form a
CRC-valid frame. For a frame inside its window GUARD keeps both cases away in
TRACK and HOLDOVER. When the enable rises on entry to ACQUIRE after CTRL.EN
is set, or on entry to LOS, nothing keeps a frame out of the wake-up time.

Each frame that the upstream receiver rejects raises exactly one error, in
this order of precedence: TDC_MISS (no TDC report), CODE_ERR (code violation,
truncation or malformed), CRC_ERR (CRC mismatch). Each has a 16-bit saturating
counter and an event. A frame that the downstream receiver rejects raises no
error and is not counted. While a response is awaited it fails the exchange
(section 12.3).

5 Sync window and state machine
===============================

5.1 States
----------

The sync state machine has five states. The table gives what each state
does and where it goes.

.. list-table:: Sync states
   :header-rows: 1
   :widths: 12 14 22 10 42

   * - State
     - Receiver
     - Servo
     - Gates
     - Leaves on
   * - OFF
     - off
     - reset to P_NOM, I = 0
     - off
     - CTRL.EN set: ACQUIRE
   * - ACQUIRE
     - always on
     - phase step on the first frame, frequency step on the third, then
       acquire steps and re-steps (section 5.3)
     - forced off
     - LOCK_COUNT consecutive updates with CORR_VALID and
       \|e\| < LOCK_THRESH, the last at fit index FIT_MIN = 10 or later:
       TRACK, locked. HOLDOVER_LIMIT consecutive misses: LOS
   * - TRACK
     - windowed
     - hand-over gains for 32 updates after lock, then track gains
       (section 5.3)
     - on
     - a window without update: HOLDOVER
   * - HOLDOVER
     - windowed, W grows
     - held, P = P_NOM + I. An update uses the gains of TRACK
     - on
     - a window with update: TRACK. HOLDOVER_LIMIT consecutive windows without
       update: LOS
   * - LOS
     - always on
     - held
     - forced off
     - any CRC-valid SYNC frame: ACQUIRE, and that frame takes the step

Clearing CTRL.EN moves every state to OFF in the next cycle. The LOCKED
status bit is set on the move from ACQUIRE to TRACK and cleared on entry to
LOS or OFF. Entry to TRACK from ACQUIRE raises LOCK, entry to HOLDOVER raises
HOLDOVER and entry to LOS raises LOS.

A state that a window decision in cycle D (section 6.1) enters reads in STATUS
from cycle D + 1. This holds for HOLDOVER, for TRACK from HOLDOVER and for LOS.
ACQUIRE after a phase step from LOS reads from cycle R + 3 of the frame's
report R. The move from ACQUIRE to TRACK waits for the servo result and the
lock count of the locking update, and TRACK reads from cycle D + 23 of that
update's decision, with LOCKED set in the same cycle.

A write in cycle a that sets CTRL.EN moves OFF to ACQUIRE, read in STATUS from
cycle a + 2.

5.2 Window
----------

In ACQUIRE after the first step, in TRACK and in HOLDOVER, every local frame
boundary s has one window. Its prediction is pred = Zf(s) + A, where Zf(s) is
the fine time of boundary s on the reference carrier and A is the arrival
offset learned from the last accepted frame (A = ts − Zf of that frame's
boundary). The window is the inclusive interval [pred − W_eff, pred + W_eff].
W_eff is WIN.W after a step and after an accepted frame, and grows by
WIN_GROW.W after every miss, saturating at 2^20 − 1. After an accepted frame
without CORR_VALID in TRACK or HOLDOVER, W_eff is WIN.W + WIN_GROW.W.

The window unit processes the windows of successive boundaries one at a time,
in sequence order. When a window is started, the expected sequence s and Zf(s)
are latched, and the decision at the end of the window uses the latched
values, even when the local sequence counter has meanwhile passed the next
boundary.

``up_rx_en_o`` rises GUARD cycles before the cycle that holds pred − W_eff.
If no leading edge has been seen, it falls RX_HOLD = 8 cycles after the cycle
that holds pred + W_eff, so that an edge on the closing boundary is still
timestamped. If a leading edge has been seen, it stays high until that frame
has been reported and, when the frame is a CRC-valid SYNC frame with
CAL_FOLLOWS set, until the CAL_REQ that follows has been reported or
CAL_HOLD_CYCLES = 1024 cycles have passed. In ACQUIRE, LOS and while a
calibration response is being sent the enable stays high.

On entry to ACQUIRE the enable rises in the cycle in which STATUS first reads
ACQUIRE, and on entry to LOS in the cycle after the one in which STATUS first
reads LOS.

A frame whose leading edge was taken while the enable was high keeps the
enable high until the frame has been reported, whatever held it high, as long
as CTRL.EN stays set.

A frame is accepted when it is a CRC-valid SYNC frame whose timestamp lies in
the window, boundaries included. Acceptance is decided from the timestamp
alone when the frame is reported. Any other SYNC frame reported while the
window is open or its hold runs is rejected; a CRC-valid one outside the
window raises WIN_REJ and counts in WINREJ_CNT. The window is open from the
cycle in which its enable rises, GUARD cycles before the cycle that holds
pred − W_eff, also in ACQUIRE, where the enable itself stays high. A
CRC-valid SYNC frame reported after the window is started but before it opens
is ignored and raises no WIN_REJ.

A CRC-valid SYNC frame reported while no window runs is ignored and raises no
WIN_REJ.

The hold of a window waits only for a frame whose leading edge the receiver
takes while the window is open. The receiver takes a leading edge in cycle
n + 3, where n is the coarse part of its timestamp, and in n + 2 or n + 4
when the edge lies close to a sampling instant. A frame taken before the
window opens can reach it only where the enable is already high, as in
ACQUIRE and LOS or during a calibration exchange. Such a frame does not hold
the window, which then ends as if no leading edge had been seen, although the
enable stays high until the frame is reported. The frame is judged as any
other when it is reported while the window is open. When it is reported
after the window has ended, it meets no window, and in ACQUIRE it then takes
the new phase step that follows a miss (section 5.3).

A frame that is not accepted leaves an open window open when it is reported,
and the window goes on to take the next leading edge. This holds for a
CAL_REQ, a CAL_RESP and a SYNC frame that fails a check as well as for a
rejected SYNC frame. The type and the checks of a frame are known only at its
report, so a frame of any type taken while the window is open holds the
window until it is reported. When the end of the window has passed by then,
the window ends with a miss in cycle R + 3 of that report (section 6.1).

Every window ends with exactly one outcome:

* update: an accepted frame with CORR_VALID set,
* no update: an accepted frame with CORR_VALID clear, or
* miss: no accepted frame by the end of the hold. A miss raises MISS and
  counts in MISS_CNT.

In TRACK an outcome without update moves to HOLDOVER. In HOLDOVER an update
moves to TRACK. HOLDOVER_LIMIT consecutive outcomes without update (misses
and frames without CORR_VALID together) move TRACK or HOLDOVER to LOS. The
count includes the outcome that moves TRACK to HOLDOVER, so with
HOLDOVER_LIMIT = 2 the second outcome without update in a row moves HOLDOVER
to LOS, and with HOLDOVER_LIMIT = 1 the first moves TRACK to LOS without
HOLDOVER. The count restarts at every update, step and lock. In ACQUIRE a miss
resets the lock count and HOLDOVER_LIMIT consecutive misses move it to LOS.

The prediction for boundary s is known once the time base has computed Zf(s),
one period before the boundary. The window therefore opens on time when
GUARD·2^FINE_W + W_eff − A ≤ T + 16·2^FINE_W, where T is the carrier period
in fine steps. When this rule is broken the receiver is enabled as soon as
the prediction is known.

A step never moves a window in absolute time. It moves the reference carrier
by its step value and sets A to the old A minus that value, where the old A
of an acquire update that the servo turns into a step is the one that its
frame set (section 6.3), so every later
prediction Zf(s) + A is where it would have been without the step. A phase
step or re-step leaves P unchanged, and the frequency step changes it only
from the commit point after the step, so the frame after any step is off its
prediction by at most the drift of one frame, which section 16 keeps below W.
This holds when the local frame that the step refers to runs M periods of the
current period word. A FRAME or P_NOM write in OFF during that frame gives it
another length, and the step does not restart the period index, so the next
window is off by the difference and misses, and the frame after it takes a new
phase step (section 5.3). Setting CTRL.EN again only after one whole local
frame at the new FRAME and P_NOM avoids this.

5.3 Acquisition
---------------

In ACQUIRE and LOS the receiver stays on and no window applies before the
step. The first CRC-valid SYNC frame takes the phase step (section 6.3). The
boundary it is referred to is the most recent local frame boundary whose
valley lies in cycle R or earlier, where R is the cycle in which the frame is
reported, whatever its distance, and the local sequence counter takes the
frame's sequence for that boundary. After the step, windows run as
in TRACK with the receiver held on.

The frames after the phase step form a least-squares fit of phase and
frequency. The fit index j is 1 for the frame of the phase step and advances
by one at every later window in ACQUIRE, whatever its outcome, up to 63. The
frame accepted in the window with j = 2 only sets A, and the servo holds P =
P_NOM + I. The frame accepted with j = 3 takes the frequency step (section
6.3). Its phase error e_full is the drift D of two frames, so the step adds
D/(2M) to I and moves the phase by D. If either window misses instead, the
block waits for a step again, and the next CRC-valid SYNC frame takes a new
phase step with j = 1. It does the same without a miss when the frame accepted
in either window has another CORR_VALID than the frame of the phase step,
because the correction then gains or loses the hop delays above, which the
frequency step would read as drift. That frame only sets A, as the frame with
j = 2 does, and STEPPED is cleared as after a miss. FREQ_SETTLED is set by
this frequency step, and calibration of the hop below starts with it (section
12.3). FREQ_SETTLED reads set from cycle S + 2 of its step cycle S (section
7.2), and the first calibration run starts in that cycle.

Every later accepted frame in ACQUIRE takes an acquire step, whether
CORR_VALID is set or not, because a correction that lacks a hop delay is a
constant that shifts the phase but not the frequency. An acquire step adds
b_j·e/M to I and moves the phase by a_j·e, where a_j and b_j are the weights
of the newest frame in the least-squares line through the frames at j = 1 and
j = 3 to j, for the phase at j and for its slope per frame. With N = j − 1
frames at positions x_i, mean x̄ and S_xx = Σ(x_i − x̄)²:

.. code-block:: text

   a_j = 1/N + (j − x̄)² / S_xx
   b_j = (j − x̄) / S_xx

The frequency step is the case j = 3, where a_3 = 1 and b_3 = 1/2. Because
every acquire step moves the carrier to the fitted line, the next frame's
e_full is the error of the line's prediction, and the steps together place
the carrier where a fit over the frames of the acquisition would. This holds
when every window from j = 3 on takes its frame. A window that misses
advances j without a frame in the fit, and the later gains are then a little
too small. The gains stop falling at j = 48. The frequency step and every
acquire step also move the phase by the drift that the old period word adds
before the new one applies, and by the change of c_f that the new y makes,
and the frame after the step is corrected for a drift that its boundary has
not yet seen, so none of these shows up as phase error (section 6.1).

The frame takes a re-step instead, when its CORR_VALID differs from that of
the frame that took the last step, or when \|e_full\| ≥ 2·LOCK_THRESH. A
re-step moves the carrier by e_full and leaves I unchanged, so the fit keeps
its frequency and starts its phase again. A frame with CORR_VALID set that
meets the threshold right after a re-step on the threshold takes a frequency
step instead, because an error that returns in the next frame is then a
frequency error and not a jump of the correction. Its D is its e_full, the
drift of one frame, so it removes half of that frequency error, and the fit
starts again with j = 3 at that frame. With CORR_VALID clear the frame takes
another re-step, because two upstream hops can complete their calibration in
consecutive frames. Acquire steps, re-steps on the threshold and the frequency
step that follows one are acquire updates that the servo turns into steps; the
other steps are decided with the window. The threshold rule takes out a
correction that changes by a hop delay while CORR_VALID stays clear, which
happens when the hop above an upstream module completes its calibration before
the hops below it. A change of the correction below the threshold is taken
into the fit as phase and slope. Such a change comes from a hop shorter than
2·LOCK_THRESH, and from the frequency steps of the modules above, which in a
chain started together fall in the frame before j = 4 and move the residence
they convert by about 6 fine steps per module at 200 ppm. The correction field
itself cannot show it, because it moves by up to a coarse cycle per hop from
frame to frame as it compensates the launch of each forwarded frame at a clock
edge.

Only acquire steps of frames with CORR_VALID set count toward LOCK_COUNT, and
a phase step, a re-step, a frequency step, a miss and an acquire step with
\|e\| ≥ LOCK_THRESH restart the count. An acquire step of a frame with
CORR_VALID clear neither counts nor restarts it. The count never exceeds 15.
Lock is taken on the frame of a counting update that finds the count at
LOCK_COUNT − 1 or more and j at FIT_MIN = 10 or more. That frame is not a
step. It is the update that completes the lock, with the gains of hand-over
update 0, KP_ACQ and KI_ACQ each divided by 2 (section 6.1). A LOCK_COUNT
written below the count therefore locks at the next counting update once j has
reached FIT_MIN.

The hand-over index h counts the updates after lock, in TRACK and in
HOLDOVER, and is cleared only on the move from ACQUIRE to TRACK. A window
without update does not advance it, and LOS, OFF and reset end the
hand-over. An update with h from 0 to 31 uses the acquire gains divided as
listed below, and every later update uses the track gains (section 6.1).

.. table:: Hand-over gains

   ==========  ===========  ===========
   Update h    KP_ACQ by    KI_ACQ by
   ==========  ===========  ===========
   0 .. 3      2            2
   4 .. 7      2            4
   8 .. 15     2            8
   16 .. 31    4            16
   ==========  ===========  ===========

The fit over FIT_MIN frames sets the error that is left at lock. At the end
of a four-hop chain, where the timestamp noise is about 400 ps RMS, a fit of
two frames would leave y within about 35 ppm RMS at 2 MHz and M = 16, and a
loop with fixed gains removes only part of that before a lock count of a few
frames is met, so the carrier drifts after lock. At j = 10 the fitted line
lies within about 0.6 times the timestamp noise of the master and its slope
within about 0.12 of that noise per frame (RMS). The noise of the acquire
steps' e_full is the line's prediction error, 1.2 to 1.9 times the timestamp
noise from j = 12 down to j = 4, which LOCK_THRESH must allow for (section
16). At M = 16 the fit reaches FIT_MIN 144 periods after the phase step.
The update that completes a lock halves its gains, so it copies half of its timestamp noise
into the phase. The hand-over then goes on for 32 frames. Its integral gain
halves each time h doubles from 4, and its proportional gain falls more
slowly, as in a least-squares fit of phase and frequency over a growing span,
so the loop stays damped while its gains step down. The track gains alone
would take some 40 frames to remove an error left at lock.

FREQ_SETTLED is cleared when a phase step is taken from ACQUIRE before the
step or from LOS, and on entry to LOS or OFF. A re-step leaves it unchanged.
The frequency step leaves y within about 35 ppm RMS at the end of a four-hop
chain at 2 MHz and M = 16 (two timestamps of 400 ps RMS over two frames of
8 µs), which is accurate enough for the turnaround of a hop calibration
(section 12.4).

After a write in cycle a that clears CTRL.EN, FREQ_SETTLED reads 0 from cycle
a + 2, and INTEG and FREQ_EST read 0 from cycle a + 3. A frame forwarded or a
response sent after the write carries the y and SETTLED that these registers
hold in the cycle in which they are taken (sections 12.1 and 12.5).

5.4 Sequence tracking
---------------------

A window's frame whose sequence differs from the latched expected sequence is
a sequence jump. The frame is accepted, SEQ_JUMP is raised and counted in
SEQJUMP_CNT, a pending phase-count command is dropped with CMD_DROP, and the
local sequence counter takes the received sequence plus the number of local
frame boundaries passed since the latched boundary. The expected sequences of
windows already queued move by the same amount. The same rule sets the
counter when a step is taken, and STATUS.SEQ then reads the new value from
cycle S + 3 of the step (section 7.2). An acquire update that the servo turns
into a step (section 5.3) sets the counter as an update does, from cycle D + 2
of its decision. Sequence jumps are not counted before
the first step, and after it they drop a pending command in every state.

6 Servo
=======

6.1 Update
----------

The servo runs once per window outcome and once per step. It converts the
frame's correction to local time, forms the phase error, and updates the
integrator I, the period word P and the frequency estimate y. All values are
two's complement. Shifts of signed values are arithmetic and round toward
minus infinity unless stated.

.. table:: Servo arithmetic

   ====  ====================================================================
   Step  Operation
   ====  ====================================================================
   1     c_loc = corr + (((corr >> 6) · y) >>> 22), in 2^-7 coarse steps
   2     c_f = c_loc >> (7 − FINE_W), in fine steps
   3     e_full = (ts − c_f) − Zf + carry, 32-bit signed, with the carry of
         the step before (step 13s below, 0 otherwise)
   4     e = e_full saturated to 18 bits signed
   5     term_i = (KI.MANT · e) shifted left by 24 − S_i (right when
         negative), saturated to 48 bits signed, with
         S_i = min(KI.SHIFT + L + c_i, 63)
   6     I = clamp(I + term_i, −I_MAX, +I_MAX)
   7     term_p = (KP.MANT · e) shifted the same way with
         S_p = min(KP.SHIFT + L + c_p, 63)
   8     P = P_NOM + I + term_p, clamped to 0 .. 2^PERIOD_W − 1
   9     y = ((I >>> 14) saturated to 18 bits · RECIP.MANT) >>> RECIP.SHIFT,
         saturated to 18 bits signed
   ====  ====================================================================

Step 2 rounds down on purpose. A timestamp truncates to its fine step, so it
is half a fine step early on average, and c_f = floor(c / q) is the integer
nearest to c / q − 1/2, which cancels that half step to within the rounding
of one integer.

I is held in P units (24 fraction bits) and is at most 31 bits in magnitude,
because I_MAX is 31 bits. y is the frequency estimate I / P_NOM with an LSB of
2^-28. RECIP is programmed as round(2^(18 + RECIP.SHIFT) / P_NOM_INT).

The acquire gains apply in ACQUIRE and in the hand-over updates of section
5.3, and the track gains in every later update in TRACK or HOLDOVER. L is the
gain normalization of section 6.2. In hand-over update h, c_p = 1 +
floor(h/16) and c_i = 1 + s, where s is the bit length of floor(h/4). The
update that completes a lock has c_p = c_i = 1, the values of h = 0. Both are
0 otherwise.

The frequency step and the acquire step of fit index j (section 5.3) run
steps 1 to 4 of the table above and then the steps listed below. L_M =
ceil(log2 M) (0 for M = 1, 8 for M = 256), and R(M) = round(2^(17 + L_M) / M)
lies in 2^17 .. 2^18 − 1 and is a constant table over M. A_j = round(2^17·a_j)
and B_j = round(2^19·b_j) come from a constant table over j = 4 .. 48, with j
above 48 taken as 48, and round(x) is floor(x + 1/2). An acquire step has
\|e_full\| < 2·LOCK_THRESH, so its e equals e_full. I so grows by e/(2M) in a
frequency step and by e·b_j/M in an acquire step, within the rounding of B_j.

.. table:: Step arithmetic

   ====  ====================================================================
   Step  Operation
   ====  ====================================================================
   5s    g = R(M) for a frequency step, g = (B_j · R(M)) >> 18 for an acquire
         step
   6s    I' = clamp(I + term, −I_MAX, +I_MAX), term = (g · e) shifted left by
         24 − 18 − L_M (right when negative) and saturated to 48 bits signed,
         as in step 5
   7s    P = P_NOM + I', clamped as in step 8, and y' from I' as in step 9
   8s    w = sat18((I' − I) >>> 16), the change of I in 2^-8 fine steps
   9s    v = (d · w + 2^7) >>> 8, in fine steps
   10s   c_f' = c_f of steps 1 and 2 computed with y' in place of y
   11s   u = e_full for a frequency step, (A_j · e + 2^16) >>> 17 for an
         acquire step
   12s   step = u + v − (c_f' − c_f), in fine steps
   13s   carry = ((d − M) · w + 2^7) >>> 8 when d > M, and 0 otherwise
   ====  ====================================================================

d is the number of periods on the old word from the frame's boundary s to the
valley from which the new word applies. It is n of section 6.2, plus one when
the reference commit point of the first valley after cycle R, at its time
before the step, is at or before the edge at which the word is written (the
end of cycle D + 17), so that this valley still takes the old word. The
step moves every boundary after s by u + v − (c_f' − c_f). Boundary s + 1 ran
only M periods on the old word, so when d > M it has moved d − M periods of
the new drift too far. The carry corrects that: it is added to the e_full of
the next window's frame in step 3, and every job clears it.

A phase step and a re-step run steps 1 to 3 only. No step loads the capture
registers. A window without
update in TRACK or HOLDOVER sets P = P_NOM + I and leaves I and y unchanged,
and so does a miss in ACQUIRE after the step. The
phase error e_full is published in PHASE_ERR at every update and at every
step.

The window decides an accepted frame in cycle D = R + 3, where R is the cycle
in which the receiver reports the frame (section 4.3). A miss is decided in
the cycle after its hold ends. That is D = R + 3 when the hold ends with the
report of a rejected frame, and D = C + RX_HOLD + 1 when no leading edge was
taken while the window was open (section 5.2), where C is the cycle that holds
pred + W_eff. These values apply
whenever the previous window's job is done, which the rule on M·T of section
16 ensures. The servo takes the job in cycle D + 1 and writes the staged
period word at the clock edge that ends the cycle given in the table below. A
reference commit point at that edge or before it takes the previous word, and
a later one takes the new word (section 7.2). A hold is the job of a window
without update, of a miss and of the frame that only sets A. The hand-over
updates of section 5.3 are updates in TRACK or HOLDOVER, and the update that
completes a lock is an update in ACQUIRE.

.. table:: Staged period word

   =================================  ============================
   Job                                Word written at the end of
   =================================  ============================
   Update in ACQUIRE                  cycle D + 18
   Frequency step, acquire step       cycle D + 17
   Update in TRACK or HOLDOVER        cycle D + 17
   Hold, P = P_NOM + I                cycle D + 4
   Phase step, re-step                never, the word is unchanged
   =================================  ============================

Every job ends within SERVO_MAX_CYCLES = 64 cycles of the decision, against at
least 2,048 cycles between frames. The time base takes the staged word at its
next reference commit point, so a word staged after a commit point is applied
at the following valley and never in the middle of a period.

6.2 Loop model
--------------

The loop is modelled per frame with the phase error e_k of frame k and the
integrator I_k, both in fine steps and fine steps per period, and with the
gains per period Kp = KP.MANT·2^-S_p and Ki = KI.MANT·2^-S_i. δ is the master
period minus P_NOM in local fine steps. The update of frame k applies from
the reference commit point of valley d after boundary k, so with d = q·M + r
(0 ≤ r < M) the interval from boundary k to boundary k + 1 runs r periods on
u_(k−q−1) and M − r periods on u_(k−q):

.. code-block:: text

   I_(k+1) = I_k + Ki·e_k
   u_k     = I_(k+1) + Kp·e_k
   e_(k+1) = e_k − r·(u_(k−q−1) − δ) − (M − r)·(u_(k−q) − δ)

A frame reported after the next local boundary has q ≥ 1, and every frame
that the rules on M of section 16 allow has d ≤ M + ceil(1064 / T_cycles),
which gives q ≤ 2.
The delay d depends on the arrival offset A, which grows along the chain, so
the servo divides its gains by 2^L, the power of two above M + n:

* n is the number of reference valleys from boundary s, included, to the
  cycle in which the frame is reported (0 when it is reported before
  boundary s),
* L is the bit length of M + n, so 2^L > M + n.

The servo result is staged within SERVO_MAX_CYCLES of the report, so the
update applies at the commit point of valley n or n + 1 after the boundary, d
is n or n + 1, and 2^L ≥ M + d. The gain per frame is then
KP.MANT·2^-(KP.SHIFT + c_p)·M / 2^L, between 1/(2·(1 + d/M)) and 1/(1 + d/M) of
the register value, and it falls as the delay grows. The verification plan's
dlsim script builds the state-space form of this model.

Gains are bounded as follows, where Kp_r = KP.MANT·2^-KP.SHIFT and Ki_r =
KI.MANT·2^-KI.SHIFT are the register values before normalization. Every
closed-loop pole must lie inside the unit circle for every M with M·T_cycles ≥
2,048, every d ≤ M + ceil(1064 / T_cycles) with T_cycles from 240 to 4,800,
and both choices of L. Acquire gains must keep the largest pole at or below
0.99 over that range. Every pair of hand-over gains of section 5.3 must keep
every pole inside the unit circle over the same range, and with the reset
acquire gains the largest hand-over pole is 0.977. The update that completes a
lock uses the pair of h = 0, which this bound covers. Track gains must keep
the two slowest poles at or above 0.9 at M = 8 and M = 16 with d ≤ 10, which
sets the loop bandwidth that filters the edge jitter. The reset gains give the
poles listed below.

.. table:: Pole magnitudes of the reset gains

   ====  ======  ==  ============  ============
   M     d       L   Acquire       Track
   ====  ======  ==  ============  ============
   8     2 .. 4  4   0.58 .. 0.63  0.94 .. 0.96
   16    2 .. 4  5   0.63 .. 0.68  0.94 .. 0.96
   16    9, 10   5   0.66 .. 0.69  0.94 .. 0.96
   16    17, 18  6   0.88          0.98
   256   3, 4    9   0.70          0.95
   9     10, 14  5   0.86 .. 0.92  0.97
   1     2       2   0.96          0.97
   ====  ======  ==  ============  ============

The row for M = 9 is 2 MHz with a frame reported up to one frame late, and the
last row is the worst case of the range, M = 1 at 100 kHz with the frame
reported after the next boundary. Over the whole range the largest acquire
pole is 0.962, computed for T_cycles from 240 to 4,800 in steps of 16 with
every M up to 40 and M = 48, 64, 128 and 256. Before lock the acquisition is
made of steps (section 5.3), so the acquire gains drive only the update that
completes a lock and the hand-over that follows it.

6.3 Phase step
--------------

A phase step and a re-step are computed from the full 32-bit e_full of steps
1 to 3, never from the saturated e. The reference carrier and every time
derived from it move by e_full fine steps and the fraction of Z is kept. A frequency step and an
acquire step move them by the step of section 6.1 instead. A phase step and a
re-step leave I, P and y unchanged. A frequency step and an acquire step also
stage the I, P and y of section 6.1, which the time base takes at its next
reference commit point as any other update.
A negative step can leave the commit point of the next valley in the past. The
time base then passes one period per reference record (section 7.2), starting
with the record in S + 4 (S + 13 when the committed period is sent again),
until the commit point of the next valley lies in the future, and these
periods produce no gate edges. They are reported like other periods, so a
boundary passed in the catch-up gets its window, because its frame is still to
come. This happens when a frame is
reported after the next local boundary at the end of a long chain. The
arrival offset A becomes the frame's ts − Zf less the step, which is c_f after
a phase step and a re-step. A phase step taken from step mode is
decided in cycle R + 2 of the report R (section 6.1). A read of PHASE_ERR
returns its e_full from cycle R + 9 on, and a read of ARRIVAL the new A from
cycle R + 11 on. Windows are started after the step, from times that include
it. Every local frame boundary after the stepping frame's boundary (the
boundary of its window, or for a phase step from step mode the boundary that
the step is referred to) gets one window, and no boundary at or before it gets
one. After a re-step, a frequency step, an acquire step or any other acquire
update that the servo turns into a step, a boundary whose window had not started at the step
keeps it with its time moved by the step, so its prediction is unchanged in
absolute time, and the first such window is started in cycle S + 3. A boundary
that passed between the report and the step gets its window with its moved
time as well.

STATUS.SEQ and PERIOD_IDX show a period passed in the catch-up from 5 cycles
before its record, which can be before the cycle that holds its valley. After
any step, the committed period sent again in S + 13 shows from that cycle or
from the cycle that holds its valley, whichever is later.

For a re-step, a frequency step and an acquire step, a read of PHASE_ERR returns the frame's
e_full from cycle S on, and a read of ARRIVAL the new A from cycle S + 2 on
(section 7.2). Until then ARRIVAL keeps the A of the frame before, except
after an acquire update that the servo turns into a step (section 5.3), for
which it reads the frame's ts − Zf from cycle D + 1 as after any update.

7 Time base and carriers
========================

7.1 Reference carrier
---------------------

The reference carrier valley Z(k) is a 56-bit fine time with 24 fraction
bits. Z(k+1) = Z(k) + P(k), added once per period in a 24-bit and a 32-bit
slice. The valley occurs at the fine time of the integer part of Z(k). Every M
valleys is a frame boundary (M = FRAME.M, 0 meaning 256), which advances the
8-bit local sequence counter, so sequences, commands and windows keep running
in holdover. The period index counts 0 .. M − 1 and is 0 in the period that
starts at a boundary. STATUS.SEQ and PERIOD_IDX show a period from the cycle
that holds its valley, except after a step (section 6.3). After reset the
reference carrier runs at P_NOM from Z(0) = 0 with sequence 0.
Clearing CTRL.EN does not restart it. In OFF it
runs on from the Z it has, fraction included, and every period takes P_NOM
(section 6.1), so the fraction of Z changes only by the fraction of P_NOM.

The period index of valley Z(k+1) is formed after the reference commit point
of Z(k) (section 7.2), from the FRAME value in the second cycle after that
commit point. It is the index of Z(k) plus one, or 0 when that sum is M or
more. A FRAME write therefore applies from the next commit point, and when the
index has already reached the new M, the next valley is a frame boundary. In
OFF the staged period word is P_NOM (section 6.1), so a P_NOM write in OFF
applies from the first reference commit point after it. The staged word is
P_NOM from cycle a + 2 of a write in cycle a that clears CTRL.EN, the first
cycle in which the sync state is OFF, and a servo job in flight then is
abandoned without staging its word. The reference commit point that ends
cycle a + 1 still takes the previous word, and every later one takes P_NOM.

7.2 Commit points
-----------------

The reference commit point of valley Z(k) is the clock edge that ends the
cycle REF_LEAD = 48 cycles before the cycle that holds Z(k). There the time
base samples the staged period word as P(k), and the planner computes the
offsets of period k + 1. The time base hands each commit point to the
planner as a reference record, 4 cycles after the cycle that the commit point
ends, and keeps at least 8 cycles between two records.

A phase step, a re-step, a frequency step and an acquire step (section 6.3)
also send records
without a commit point. The time base takes the step in cycle S, which is
R + 9 for a phase step, R + 11 for a re-step and R + 26 for a frequency
step and an acquire step, where R is the cycle in which the frame is
reported. In cycle S + 4 it sends
the record of the period in progress with its moved times. When the commit
point of the next valley ended in cycle S − 2 or earlier, at its time before
the step, it then sends that committed period again with its moved times, in
cycle S + 13. A commit point that ended in S − 2 sends no record of its own in
S + 2; its period is sent only in S + 13. A commit point that ended in cycle
S − 1 or S is dropped and taken again at its moved time, as any commit point.
A step record that would come within 8 cycles of the record before it waits
until 8 cycles have passed, and the second record follows the first by 9
cycles.

The commit point of phase i for its valley V_i(k) is the edge that ends the
cycle COMMIT_LEAD = 32 cycles before the cycle that holds V_i(k). There the
duty, carrier mode, dead times and minimum pulse of the phase are sampled, and
the period's edges are computed before the valley. A value written at that
same edge is not sampled and applies from the next commit point.

COMMIT_LEAD covers the case in which all NPH = 8 phases commit in the same
cycle on the shared multiplier.

7.3 Phase carriers
------------------

Phase i has its valley k at V_i(k) = int(Z(k)) + off_i(k), with
0 ≤ off_i(k) < T, and its period k runs from V_i(k) to V_i(k+1). Its length
is T_i(k) = V_i(k+1) − V_i(k), which includes any offset step. The shadow
registers of a phase (duty, mode, dead times, minimum pulse, offset) load
only at the phase's valley.

The offset of V_i(k+1) is planned from int(P(k)) (section 8.1), while V_i(k)
was planned from int(P(k − 1)). A period word shorter than the one before it
by more than T/N, as after a P_NOM write, can therefore leave V_i(k) at or
after int(Z(k+1)). The carrier then leaves out V_i(k+1), and every later
V_i(m) for which V_i(k) is not before int(Z(m)). Period k of the phase runs
from V_i(k) to the first valley V_i(m) that is kept, with T = int(P(m − 1))
in section 10.1. Each valley thus lies after the one before it, and a phase
never has more than three valleys waiting for their commit point or shadow
load.

A phase step (section 6.3) moves every later valley. The first reference
record after the step that does not continue the previous one empties the
valley queue of every phase, and a valley whose commit point has already
passed when it reaches the head of its queue, as after a catch-up, is
dropped. Either event produces no gate edges for the periods removed and
stops the phase, which starts again at a later valley (section 10.3). The
carriers therefore take no catch-up flag from the time base. Phase steps,
frequency steps and re-steps are taken only in ACQUIRE and LOS (section 5.3),
where every phase is forced off, so no state in which the gates run takes a
step, and a removed period never cuts a running pulse.

8 Planner
=========

8.1 Active phases
-----------------

Local phase i has the global index g = PHASE_CFG.BASE + i and is active when
g < N. Its target offset is round(g·T/N), where T is int(P(k)). The quotient
T/N is formed with a constant table of round(2^30/N), so the target differs
from the exact value by less than half a fine step, and by exactly half a
fine step only when g·T/N lies halfway between two fine steps. Targets are
recomputed whenever N or int(P) changes, also during a re-spread.

N is 0 after reset, so no phase is active until a frame has been accepted. In
ACQUIRE, N takes each accepted frame's active count at once, and every active
phase sits at its target. Whether a plan places the active phases at their
targets at once or re-spreads them (section 8.3) is decided by the state in
the cycle of the plan's record, which for a commit point comes 4 cycles after
the one that the commit point ends. A plan made in ACQUIRE, while the block is
not locked, or after a plan with N = 0 places them at their targets at once,
added phases included, without the wait D of section 8.3. A plan made while
the block is locked outside ACQUIRE re-spreads a change of N, also a change
taken in ACQUIRE from the frame that locks the block, so that no offset jumps
once gates may run.

The planner makes one plan from each reference record (section 7.2), and the
record of the reference commit point of Z(k) plans the phases and offsets of
period k + 1. A plan takes the N that STATUS.N reads in the cycle of its
record, with one exception. When a command or late change is pending in the
cycle of the record whose planned period starts at a frame boundary and is due
at that boundary (section 8.2), that record takes the N it applies, and so do
the records that follow before the boundary passes, whatever STATUS.N reads
then. Without such a change every record takes STATUS.N. A command armed after
that record still applies its N at the boundary (section 8.3), and plans take
it from the first record after the boundary. The records that a phase step, a
re-step, a frequency step or an acquire step sends make plans in the same way.
STATUS.N reads the active count of an accepted frame, which N takes at once in
ACQUIRE, from cycle R + 9, where R is the cycle in which the frame is
reported, and CMD_STATUS shows the frame's command from the same cycle. For a
frame that takes a phase step, a re-step or a frequency step that the window
decides, that cycle is S + 7, where S is the cycle of the step (section 7.2).
A count taken after a record applies from the next plan. The plan runs phase i
when g < N for that N, except that in a re-spread an added phase runs only
from the period k_a + D in which it starts (section 8.3), while a shed phase
leaves at k_a.

A PHASE_CFG.BASE write changes g of every local phase from the next plan on,
and k_w denotes the period of the first plan that takes the new BASE. A plan
made at once places every active phase at its new target. In a plan that
re-spreads, a phase that stays active (PHASE_STATUS.ACTIVE) moves to its new
target at T >> 6 fine steps per period as in section 8.3, whether its gates
run or not, and an active phase whose new g is N or more leaves as a shed
phase does. The phases that stay active move by the same number of global
positions, so they keep their order. A phase that the write makes active
starts at its own target in the first period after k_w in which every phase
that stays active sits at its own target. It never starts in period k_a of a
change of N, nor before the period k_a + D in which the added phases of a
re-spread in progress start. Its earliest start is therefore period k_w + 1.
Until then no other phase of the module starts, including an added phase of
a change of N. A BASE write is local to one module, so these starts are not
matched across the chain.

PHASE_STATUS.ACTIVE shows the phases that the last plan runs, in every state,
from 8 cycles after the cycle of its record until the same cycle of the next
plan. For the record of a commit point this is 12 cycles after the cycle that
the commit point ends, that is 36 cycles before the cycle that holds Z(k).
Whether a phase has gates running is shown in PHASE_STATUS.RUNNING (section
10.3).

8.2 Phase-count commands
------------------------

A valid command (new N at sequence S) in an accepted frame is armed. The
master carries a command in the frames before S and not in frame S itself. A
repeat of the pending command changes nothing, and a different one replaces
it. The command applies at the local frame boundary at which the local
sequence counter becomes S and raises CMD_APPLY, also when frame S itself is
late or missed and in holdover. If (S − local sequence) modulo 256 is 0 or at
least 128 when the command is armed, S has passed and the command applies at
the next local boundary with CMD_LATE. The command is armed in the cycle
before CMD_STATUS shows it (section 8.1), against the sequence that STATUS.SEQ
reads in that cycle. The planner applies a boundary's command one cycle after
STATUS.SEQ first reads the boundary's sequence, so a command armed in that
first cycle counts as late but still applies at that boundary, with CMD_LATE.
A sequence jump drops a pending command with CMD_DROP before the jump frame's
own command is armed. Clearing CTRL.EN drops a pending command and a late
active-count change still to apply, without an event, because the frames after
the next enable set N again. No command or late change applies in OFF, and
CMD_STATUS.PENDING reads 0 from the cycle after the first one in which
STATUS.STATE reads OFF.

The active count of each accepted frame is the N in force at that frame's own
boundary. Once the block is locked, it is compared with the local N that was
in force at the latched boundary of its window. The local N is recorded as
each local boundary passes and is kept for the last four boundaries. A frame
whose latched boundary has no record, because it has not passed since reset or
since the last sequence jump, or lies further back, is not compared. A
sequence-jump frame is itself compared with the record of its latched
boundary, and the records are cleared after it. On a mismatch the frame's
active count applies at the next local boundary as a command does, with
CMD_LATE. This recovers a module that missed a command. When such a late
change and a pending command fall on the same boundary, the command is applied
after it and wins. At the end of a long chain frame S − 1 can be reported
after boundary S. Its command then arms late and applies again at S + 1 with
CMD_LATE, which leaves N unchanged.

8.3 Re-spread
-------------

When N changes from N_old to N_new at reference period k_a (the first period
of the boundary), phases that become inactive finish the pulse in progress
and stop at their next valley. Phases that stay active move toward their new
targets by exactly T >> 6 fine steps per period, in a straight line that
never wraps through T, and land on the target with the last, shorter step.
The offset of period k + 1 is computed at the reference commit point of
period k, and period k_a already takes the first step. A command armed after
the reference commit point of the last period before its boundary still
applies its N at that boundary, and its re-spread starts one period later.
Newly added phases start at their own targets in period k_a + D, with

.. code-block:: text

   D = ((64 · (min(N_old, N_new) − 1) · |R(N_new) − R(N_old)|) >> 30) + 2 + D_rest
   R(n) = round(2^30 / n)

where D_rest is the number of periods still to wait before the start of the
phases of a re-spread that is still in progress, or 0. Phases of the earlier
re-spread that have not started yet start with the new ones. Every module
computes D from N_old and N_new alone, so the starts agree across the chain.
A change from 8 to 3 has no added phases and completes within 27 periods.

D_rest counts only while phases added by the earlier change (its global
indices N_old to N_new − 1 that are below the new N) are still to start,
wherever they are in the chain. Phases whose start period is the new k_a count
as still to start and start with the new ones.

A backward offset step shortens a period by up to T/64. At duties whose off
time is under T/64 plus the dead time plus the minimum pulse, the clamp of
section 10.2 merges the pulse with the next one instead of truncating it.

9 Duty stream
=============

``s_axis_tready_o`` is low while ``rst_ni`` is low and in the first cycle
after release, and high in every later cycle. Every beat is accepted. A beat
writes the staged duty of phase ``tdata[23:16]``, and a later beat overwrites
an earlier one. A beat whose phase index is NPH or more is dropped and raises
AXIS_ERR. The duty is an unsigned fraction of the period, D = tdata[15:0] /
65536. The staged duty of every phase is 0 after reset. A beat accepted at a
phase's commit point applies from the next commit point.

10 Modulator and gate outputs
=============================

10.1 Edges of a period
----------------------

For phase i and its period k, with valley V, next valley V', T_i = V' − V,
T = int(P(k)) and the staged duty d sampled at the commit point, the nominal
pulse width is W = (d·T + 2^15) >> 16. The nominal pulse is [rise, fall) with

* triangle mode: rise = V + ((T_i − W) >> 1), fall = rise + W,
* sawtooth mode: rise = V, fall = V + W.

The modulator works on the switch command s, which is high during the pulse.
A rising s at time r turns the low side off at r and the high side on at
r + DT_H. A falling s at time f turns the high side off at f and the low side
on at f + DT_L. Dead times below one coarse step are taken as one coarse step,
so complementary edges never fall in the same cycle.

10.2 Per-leg clamps
-------------------

MINP = max(MIN_PULSE, 2^(FINE_W+1)) is the minimum on-time of a leg. Each
phase carries from period to period whether s is high at the valley (s_V) and
the time L at which the low side last turned on or will turn on, that is the
last fall of s plus the DT_L committed with it, or the value set at a start
(section 10.3). A period is clamped as
follows, in this order:

1. 0 % when W < DT_H + MINP. s is low for the whole period. If s_V is high, s
   falls at V and L becomes V + DT_L. If s_V is low, L is kept.
2. 100 % when the off-time T_i − W is under DT_L + MINP, or when s_V is low and
   rise < L + MINP (the low-side pulse across the valley would be short, which
   includes an offset step and a change of mode or DT_L). s is high for the
   whole period. If s_V is low, s rises at r = max(V, L + MINP), so that a
   low-side pulse that has started, or is pending from the previous period, is
   kept for MINP and never cut.
3. Otherwise s rises at rise if s_V is low, and falls at fall, and L becomes
   fall + DT_L.

The high side's on-time is then at least MINP and the low side's as well, and
complementary legs are never on together. In triangle mode with unchanged
settings the second test of rule 2 is the off-time across the valley,
rise − (fall of the previous period) < DT_L + MINP.

10.3 Start and stop
-------------------

A phase runs when it is active, CTRL.GATE_EN is set, the block is locked, its
fault latch is clear and its synchronized fault input is low. It starts at its
first valley V at which this holds at the commit point, with s_V low. The
conditions are read in the cycle that the commit point ends (section 7.2): the
block counts as locked when STATUS reads LOCKED set with STATE TRACK or
HOLDOVER in that cycle, and a phase is active when it is active in the period
that starts at V (section 8.1). When its first period is clamped to 0 % or its
nominal rise is at least V + MINP, the low side turns on at V and L = V.
Otherwise L = V − MINP and the low side stays off until the first fall. In
either case the first period is clamped only by rule 1 and by the off-time
test of rule 2 (section 10.2), as any other period, and in sawtooth mode its
pulse rises at V.

A phase that stops running at a valley has both legs forced off from that
valley. A fault, LOS, OFF or a cleared CTRL.GATE_EN forces both legs off at
once (section 11), and the phase restarts at a later valley.

PHASE_STATUS.RUNNING shows which phases run. A bit is set from 2 cycles
before the cycle that holds the valley at which the phase starts, and cleared
from 2 cycles before the cycle that holds the valley at which it stops. A
force clears it no later than the gate ports show the forced-off value.

10.4 Gate outputs
-----------------

Each leg holds up to three pending edges in time order, because in triangle
mode the low side's turn-on can fall after the next valley. An edge at fine
time C·2^FINE_W + f is sent in cycle C − 1 as described in section 3.2. An
edge that would turn a leg on while its complement is on is dropped and
raises ILOCK. This never happens in normal operation and is a last interlock.

While a phase is forced off, both of its legs drive strobe 1, level 0 and fine
code 0 in every cycle, and their pending edges are discarded.

11 Protection
=============

Each ``fault_i`` bit passes through a two-flop synchronizer and sets the
phase's fault latch. Every rise of the synchronized input raises FAULT, also
while the latch is still set. A fault pulse must be at least two cycles wide.
The gate ports of the phase show the forced-off value from cycle
n + FAULT_OFF_CYCLES at the latest, where n is the cycle in which ``fault_i``
rises and FAULT_OFF_CYCLES = 6. A ``fault_i`` bit that is high when ``rst_ni``
is released acts as a rise in the cycle in which ``rst_ni`` rises.

Writing 1 to a bit of FAULT in the access phase of cycle a clears its latch at
the end of cycle a + 1 when the synchronized input is low in cycle a + 1, so
FAULT reads the bit clear from cycle a + 2. The phase restarts at the first
valley whose commit point ends in cycle a + 2 or later and meets the other
conditions of section 10.3.

On entry to LOS every phase is forced off from cycle c + LOS_OFF_CYCLES at the
latest, where c is the cycle before the window's decision D (section 6.1) and
LOS_OFF_CYCLES = 4. After a miss c is the cycle in which the window's hold
ends. After an accepted frame without CORR_VALID c is R + 2, where R is the
cycle in which the frame is reported.

12 Chain operation
==================

12.1 Forwarding
---------------

A CRC-valid SYNC frame from ``up_rx_i`` is sent again on ``dn_tx_o`` as soon
as its CRC has been checked, whether or not the local window accepted it. The
forwarded correction is the received correction plus the calibrated
downstream hop delay plus the residence time, the launch time of the
forwarded leading edge minus the received timestamp. The residence is counted
in local fine steps and converted to master time before it is added.
CORR_VALID is forwarded set only when it was set in the received frame and
the downstream hop calibration is complete, and CAL_FOLLOWS is set when a
calibration run is in progress (section 12.3). The CRC is
regenerated. A frame with a CRC error, code violation or TDC miss is not
forwarded. The transmitter places the leading edge at a clock edge, so its
launch time has a fine part of 0. M periods must exceed the chain latency
(about one frame length per hop) plus the window.

A SYNC frame reported in cycle r is launched at the edge that starts cycle
r + 23, or 45 cycles after the last chip of the previous forwarded frame when
that is later, and the residence includes the wait. This holds whatever
calibration is in progress. Only SYNC frames far closer than section 16 allows
meet the wait, with 24 to 44 cycles of idle line between them. A calibration
request never delays the launch, because a request is launched only while the
upstream receiver has no frame in progress (section 12.3). A request and its
minimum gap take 408 cycles, and a SYNC frame is reported at least 920 cycles
after its leading edge was taken, so the request has left the line before the
frame is reported. The residence of a forwarded frame is therefore its report
latency plus 23 cycles, at every exchange count and every frame spacing that
section 16 allows (M·T ≥ 2,048 cycles in a calibrating chain).

A timestamp truncates the transition time to its fine step, so the transition
lies on average half a fine step after it. The residence is measured from that
centre and converted to master time with rounding, as listed below. Shifts
round toward minus infinity as in section 6.1.

.. table:: Forwarded correction

   ====  ====================================================================
   Step  Operation
   ====  ====================================================================
   1     res = launch − ts, in local fine steps
   2     res_c = res · 2^(7 − FINE_W) − ((res · y + 2^(20 + FINE_W)) >>
         (21 + FINE_W)) − 2^(6 − FINE_W), in correction units of master time
   3     corr_out = corr + HOP + res_c, clamped to 0 .. 2^24 − 1
   ====  ====================================================================

HOP is the hop delay in use (HOP_DELAY). y, HOP and whether the downstream
hop calibration is complete are taken 22 cycles before the launch, so a frame
never carries CORR_VALID with the hop delay in use before the run was done. The downstream hop calibration is complete once a run has
been done since reset (section 12.3), and while HOP_DEFAULT is not zero. The
type,
sequence, active count and command fields are sent unchanged.

The forwarder holds one SYNC frame. A SYNC frame reported before the previous
one has been launched is not forwarded. This does not happen with frames
spaced as the master sends them.

12.2 Hop calibration
--------------------

Each module calibrates the hop below it. A calibration starts with the first
frequency step after reset, and again on CAL_CTRL.START. It is a run of
2^CAL_CTRL.LOG2 exchanges. The requester sets CAL_FOLLOWS in a forwarded
SYNC frame and sends CAL_REQ on ``dn_tx_o`` after the minimum gap, at t1. The
downstream module, whose upstream receiver is still on, timestamps the
request (t2), sends CAL_RESP on ``up_tx_o`` at t3 with the turnaround
t3 − t2 converted to master time and with SETTLED telling whether its own
frequency estimate had settled, and keeps its upstream receiver on for
CAL_HOLD_CYCLES so that the next request can follow at once. The requester
timestamps the response on ``dn_rx_i`` at t4, with ``dn_rx_en_o`` high only
while it awaits a response. The hop delay is the sum of (t4 − t1) converted to
master time, minus the sum of turnarounds, shifted right by LOG2 + 1. A
response that does not come within CAL_CTRL.TIMEOUT cycles, or is not
CRC-valid, is discarded and the request repeated, up to CAL_CTRL.RETRY times
for the run, after which CAL_FAIL is raised and the last good value or
HOP_DEFAULT is used. A repeated request waits for the next forwarded SYNC
frame, flagged CAL_FOLLOWS, because the responder's hold may have ended. Each
request carries a new exchange tag in its sequence field, the response
returns it, and a response whose tag is not the one awaited is discarded. A
run in progress keeps the old value in use until it completes and raises
CAL_DONE. A request never delays a forwarded SYNC frame. A module reset
alone keeps working, because the hop above it is calibrated by its upstream
neighbour.

12.3 Calibration runs
---------------------

The first run starts in cycle S + 2 of the first frequency step after reset
(section 5.3), unless a run is already in progress. Its first exchange
follows the next forwarded SYNC frame, and exchanges answered before the
responder's FREQ_SETTLED are repeated as unsettled, so every hop of a chain
started together calibrates in parallel from the frequency step of its
responder on. Every later run starts on
CAL_CTRL.START or repeats a failed run as described below, and a START
written during a run is ignored. LOG2, RETRY and
TIMEOUT are sampled when a run starts, so a write to CAL_CTRL during a run
applies to the next one. STATUS.CAL_BUSY is high from the start of a run to
its end.

The first request of a run and every repeated request wait for the next
forwarded SYNC frame, without a time limit, and follow it with CAL_FOLLOWS
set in that frame. After a good response reported in cycle R the next request
is ready in cycle R + 4.
Every SYNC frame forwarded while a run is in progress, in the cycle before
its launch, carries CAL_FOLLOWS, so the downstream receiver stays on after it
(section 5.2) whether a request waits or an exchange is in flight. A request
that waits in the cycle before the launch of a SYNC frame follows that frame,
also when it begins to wait in that cycle. The first request of a run waits
from the first cycle in which CAL_BUSY is set, and a repeated request from the
cycle after the one in which its exchange ends. For a SYNC frame reported in
cycle r, the request of a START that takes effect in r + 21, or the repeat of
an exchange that ends in r + 21, therefore follows that frame, and one of
cycle r + 22 follows the next. The exchange tag is an 8-bit count that
advances by one for every request, repeats included.

A ready request is launched at the first edge at which three conditions hold:
``dn_tx_o`` is idle with its minimum gap passed, no SYNC frame waits to be
forwarded, and the upstream receiver has no frame in progress. A frame is in
progress from the cycle after the one in which the receiver takes its leading
edge, at most SYNC_STAGES + 3 cycles after the cycle of the transition, to the
cycle after the one in which the frame is reported or abandoned. The wait for
these conditions has no time limit. A SYNC frame is reported at most about 945
cycles after its leading edge was taken and is launched 23 cycles later, and
with its gap it holds ``dn_tx_o`` for 960 cycles, so ``dn_tx_o`` is free from
about 1,930 cycles after the leading edge was taken until the next leading
edge. This leaves room for a request only when frames are at least 2,048
cycles apart (section 16). With closer frames no request is launched and the
run does not end.

A response is good when it is a CRC-valid CAL_RESP with the awaited tag and
SETTLED set, reported in cycles L + 1 to L + TIMEOUT, where L is the cycle in
which the request was launched. A CRC-valid CAL_RESP with the awaited tag and
SETTLED clear ends the exchange as unsettled: the exchange is neither good nor
failed, takes no retry, and is repeated after the next forwarded SYNC frame.
A frame on ``dn_rx_i`` that is not CRC-valid fails the exchange at once. A
CRC-valid frame of another type or with another tag is ignored, and the wait
goes on. When no good or unsettled response has been reported by cycle
L + TIMEOUT, the exchange fails in cycle L + TIMEOUT + 1. ``dn_rx_en_o`` is
high from cycle L + 1 to the cycle in which the exchange ends, and low at
every other time. A failed exchange is
repeated, and the run fails at the failed exchange that follows RETRY repeats.
A frame on ``dn_rx_i`` reported while no request is outstanding, that is
outside the cycles L + 1 to L + TIMEOUT of the last request or after its
exchange has ended, is ignored and uses no retry. The outcomes of a run are
listed below.

.. table:: Calibration outcomes

   =======  ===========================  ======================================
   Outcome  Condition                    Effect
   =======  ===========================  ======================================
   done     2^LOG2 good exchanges        the new hop delay is in use and in
                                         HOP_DELAY, STATUS.CAL_DONE is set and
                                         CAL_DONE is raised
   fail     RETRY + 1 failed exchanges   the hop delay in use is unchanged and
                                         CAL_FAIL is raised
   =======  ===========================  ======================================

Every run that ends raises exactly one of the two events. Once set,
STATUS.CAL_DONE stays set until reset. Until the first run is done the hop
delay in use is HOP_DEFAULT, and a write to HOP_DEFAULT applies at once.

A run starts in a cycle in which CAL_BUSY is clear, CAL_BUSY is set from the
next cycle, and the run raises its event in the first cycle in which
CAL_BUSY is clear again. CAL_CTRL.START takes effect in the cycle after the
access phase of its write. It starts a run when CAL_BUSY is clear in that
cycle and is ignored otherwise.

A done run takes its hop delay into use, sets STATUS.CAL_DONE, clears
CAL_BUSY and raises CAL_DONE in cycle R + 32 + FINE_W, where R is the cycle
in which its last good response is reported. This holds when the master-time
conversion of the hop delay is not interrupted. The forwarder and the
responder share the conversion unit and go first, and each of their
conversions that starts during the hop delay's conversion delays it by at
most 43 + FINE_W cycles. At most one of each can start, so the cycle is at
most R + 118 + 3·FINE_W. The new hop delay is then carried by every SYNC
frame launched 22 cycles or more after that cycle (section 12.1).

Until a run has been done since reset, and while HOP_DEFAULT is zero, a
failed run is followed by a new run with the rules of the first. The new run
starts in the cycle after the upstream receiver reports the 64th CRC-valid
SYNC frame since the failed run raised its event, unless a run has started
before. A module with no module below it therefore repeats its runs until
software writes a nonzero HOP_DEFAULT, which also makes the hop complete for
CORR_VALID (section 12.1). Each of its runs fails after RETRY + 1 exchanges,
one per frame, with ``dn_rx_en_o`` high for TIMEOUT + 1 cycles in each, so
with the reset values at 1 MHz and M = 16 the down receiver is on for 18,441
of every 560,640 cycles (3.3 %). A module below that comes up later is
calibrated within 64 frames plus one run (1,168 periods at M = 16). The first run of a
cold chain is not delayed by this, because its responders are on from the
start and answer with SETTLED clear, which uses no retry.

A run that waits for a forwarded SYNC frame stays in progress while the
module is in OFF, with ``dn_rx_en_o`` low, and goes on when frames are
forwarded again.

A request that is ready when the module enters OFF is launched, and its
exchange runs in OFF.

12.4 Hop delay arithmetic
-------------------------

The hop delay of a done run is computed from its N = 2^LOG2 good exchanges
as listed below. The round trips are summed in local fine steps and the
turnarounds in correction units, and y is taken after the last exchange.
Each response timestamp t4 is taken at the centre of its fine step, as t2 is
in the turnaround (section 12.5), so every exchange adds half a fine step to
the round trip. Shifts round toward minus infinity as in section 6.1.

.. table:: Hop delay arithmetic

   ====  ====================================================================
   Step  Operation
   ====  ====================================================================
   1     S_rtt = Σ (t4 − t1), in local fine steps
   2     S_turn = Σ turnaround, in correction units
   3     S_c = S_rtt · 2^(7 − FINE_W) − ((S_rtt · y + 2^(20 + FINE_W)) >>
         (21 + FINE_W)) + N · 2^(6 − FINE_W), in correction units
   4     D = S_c − S_turn
   5     HOP = (D + N) >> (LOG2 + 1), clamped to 0 .. 2^24 − 1
   ====  ====================================================================

H is the delay from the clock edge that launches a forwarded frame to the
time that the module below takes as its leading edge, with the link delay
taken equal in both directions. The bound on HOP − H is built from the six terms
below, with q the fine step, u the correction unit (2^-7 coarse step), σ_e
the RMS edge jitter of the link, δy the error of a module's y against its
true frequency offset from the master, and the path delays of the second
table.

.. table:: Hop delay error terms

   =============================  ==========================  ===============================
   Term                           Bound                       Reason
   =============================  ==========================  ===============================
   timestamp quantization         q / 2                       t2 and t4 each lie within half
                                                              a fine step of their centres
   rounding                       u                           turnaround, S_c and HOP are
                                                              each rounded to a unit
   jitter                         4 · σ_e / √(2N)             two jittered edges per
                                                              exchange, averaged over N
   frequency estimate             (T_rtt·\|δy_req\| +         round trip and turnaround
                                  T_turn·\|δy_rsp\|) / 2      converted with y
   launch delay                   \|o_dn − o_up\| / 2         the round trip holds o_up
                                  ≤ 25 ps                     where H holds o_dn
   line drivers and TDC paths     \|d_dn − d_up + r_up −      the round trip holds d_up and
                                  r_dn\| / 2 ≤ 25 ps          r_dn where H holds d_dn and
                                                              r_up
   =============================  ==========================  ===============================

The path delays of the last two terms are listed below. Each is taken at the
rising edge, which carries the timestamps.

.. table:: Launch and receive path delays

   =====  ==================================================================
   Delay  Path
   =====  ==================================================================
   o_dn   launching clock edge to ``dn_tx_o`` of the requester
   o_up   launching clock edge to ``up_tx_o`` of the responder
   d_dn   line driver from ``dn_tx_o`` to the link below
   d_up   line driver from ``up_tx_o`` to the link above
   r_up   link above to the TDC of ``up_rx_i``
   r_dn   link below to the TDC of ``dn_rx_i``
   =====  ==================================================================

o_dn and o_up cover the clock tree insertion, the clock-to-output delay of
the transmitter flop and the output buffering. The layout holds o_dn − o_up
of one module within ±50 ps at the slow and the fast corner, which bounds
the launch delay term at 25 ps for two modules at one supply and
temperature. Between modules at different operating points, the change of
o_up between them adds to it. The integrator must hold d_dn − d_up + r_up −
r_dn within ±50 ps on every hop. Both terms have the same sign at every hop
of a chain built of one design, so they add up along it, and module n of a
chain can be off by n − 1 times their sum (150 ps at module 4). No register
shows this offset.

T_turn is about 406 cycles (845 ns) and T_rtt is T_turn plus twice the hop
delay. The mean of HOP − H over many runs is within u plus the frequency
term and the last two terms, because the first two terms average out when
the jitter spreads each edge over more than a fine step. The jitter term is
four standard deviations of the average of the 2N jittered edges, so with
Gaussian jitter a run exceeds the sum of the bounds with a probability of
about 6·10^-5, and a test over many runs sets its limit to match. With the
reset values (N = 8) and 200 ps RMS jitter, the jitter term is 200 ps and
the first three terms sum to 249 ps at FINE_W = 5. The last two terms add
50 ps, so the bound is 299 ps plus the frequency term, which is 9 ps when
\|δy\| ≤ 10 ppm at both ends. A module answers with SETTLED only once its
frequency estimate has settled (section 12.5), so δy_rsp is the settled
error and never the full crystal offset.

12.5 Responder
--------------

A module answers every CRC-valid CAL_REQ that its upstream receiver reports,
except one that arrives while its previous response is in progress, which is
not answered. A response is in progress from the report of its request to
the end of its minimum gap. A request reported in cycle r is answered with a
CAL_RESP launched at the edge that starts cycle r + 22 when ``up_tx_o`` is
idle. The response carries the request's tag, the turnaround and SETTLED,
formed as listed below with y and FREQ_SETTLED taken 21 cycles before the
launch. The turnaround is measured from the centre of the fine step of t2.

.. table:: Turnaround

   ====  ====================================================================
   Step  Operation
   ====  ====================================================================
   1     turn = t3 − t2, in local fine steps
   2     turnaround = turn · 2^(7 − FINE_W) − ((turn · y + 2^(20 + FINE_W)) >>
         (21 + FINE_W)) − 2^(6 − FINE_W), clamped to 0 .. 2^24 − 1
   3     SETTLED = FREQ_SETTLED
   ====  ====================================================================

The upstream receiver is held on from the report of the request until
CAL_HOLD_CYCLES cycles after the end of the response's minimum gap, so that
a request that follows at once is received. A module in OFF has its
receiver off and answers nothing.

13 Registers
============

13.1 Access
-----------

The APB4 slave has no wait states. ``pready_o`` is low while ``rst_ni`` is low
and in the first cycle after release, and high afterwards. Read data is valid
in the access phase. A write updates the bytes whose ``pstrb_i`` bit is set.
``pprot_i`` is ignored and ``paddr_i[1:0]`` is ignored. An access to an
address that is not in the map completes with ``pslverr_o`` high, and a write
to it has no effect. A write to a read-only register is ignored without
error. Fields not listed read as 0.

Access types are RW (read and write), RO (read only), W1C (write 1 to clear a
bit), WC (any write clears the register, whatever ``pstrb_i`` holds) and W1S
(write 1 to start, reads 0). Read data is driven combinationally from
``paddr_i`` in the access phase. It is the value that the register holds in
the access cycle, so a change that the block makes in that cycle is read from
the next access on. A write changes the register at the end of its access
cycle, except that a fault latch clears a cycle later (section 11). P_NOM_FRAC
reads the value last written to it, which takes effect with the next P_NOM_INT
write. Signed fields narrower than 32 bits read with 0 in the bits above them.
PHASE_STATUS.ACTIVE shows the phases that the planner's last plan runs
(section 8.1).

13.2 Map
--------

The register map is listed below. Reset values that depend on FINE_W are
given as expressions.

.. table:: Register map

   ======  ============  ======  ========================================================
   Offset  Name          Access  Fields
   ======  ============  ======  ========================================================
   0x000   ID            RO      [31:16] 0x5650, [15:8] NPH, [7:0] FINE_W
   0x004   CTRL          RW      [0] EN, [1] GATE_EN. Reset 0
   0x008   STATUS        RO      [2:0] STATE (0 OFF, 1 ACQUIRE, 2 TRACK, 3 HOLDOVER, 4 LOS),
                                 [3] LOCKED, [4] STEPPED, [5] FREQ_SETTLED, [6] CAL_DONE,
                                 [7] CAL_BUSY, [13:8] N, [23:16] SEQ, [31:24] PERIOD_IDX.
                                 STEPPED is set from cycle S + 2 of every step (section
                                 7.2) and cleared in OFF and when a window before the
                                 frequency step misses or takes a frame with another
                                 CORR_VALID (section 5.3). It stays set in LOS
                                 and reads 0 from cycle R + 3 of the phase step that
                                 leaves LOS until that step sets it
   0x00C   CMD_STATUS    RO      [0] PENDING, [13:8] N_NEW, [23:16] APPLY_SEQ
   0x010   P_NOM_FRAC    RW      [23:0] fraction of P_NOM. Reset 0
   0x014   P_NOM_INT     RW      [PERIOD_INT_W−1:0] integer part of P_NOM. Reset 480·2^FINE_W.
                                 A write applies P_NOM_FRAC and P_NOM_INT together
   0x018   FRAME         RW      [7:0] M, 0 meaning 256. Reset 16
   0x01C   WIN           RW      [19:0] W, window half-width in fine steps. Reset 16·2^FINE_W
   0x020   WIN_GROW      RW      [19:0] growth per window without update. Reset 2^FINE_W
   0x024   GUARD         RW      [15:0] receiver wake-up lead in cycles. Reset 96
   0x028   HOLDOVER      RW      [7:0] HOLDOVER_LIMIT, 1..255. Reset 32
   0x02C   LOCK          RW      [15:0] LOCK_THRESH in fine steps, [19:16] LOCK_COUNT.
                                 Reset 2^FINE_W and 4
   0x030   KP_ACQ        RW      [17:0] MANT, [29:24] SHIFT. Reset 0x20000, 17
   0x034   KI_ACQ        RW      [17:0] MANT, [29:24] SHIFT. Reset 0x20000, 19
   0x038   KP_TRK        RW      [17:0] MANT, [29:24] SHIFT. Reset 0x31EB8, 20
   0x03C   KI_TRK        RW      [17:0] MANT, [29:24] SHIFT. Reset 0x28F5C, 25
   0x040   I_MAX         RW      [30:0] integrator clamp in P units. Reset 0x2000_0000
   0x044   RECIP         RW      [17:0] MANT, [29:24] SHIFT. Reset 139810, 8 + FINE_W
   0x048   PHASE_CFG     RW      [4:0] BASE, [15:8] MODE (bit i: 1 sawtooth, 0 triangle).
                                 Reset 0. Bits of MODE for phases NPH and above read as
                                 written and have no effect
   0x04C   DEADTIME      RW      [15:0] DT_H, [31:16] DT_L, in fine steps. Reset 16·2^FINE_W
                                 each
   0x050   MIN_PULSE     RW      [15:0] in fine steps. Reset 4·2^FINE_W
   0x054   CAL_CTRL      RW/W1S  [0] START (W1S), [3:1] LOG2, [7:4] RETRY, [31:16] TIMEOUT
                                 in cycles. Reset 0, 3, 8, 2048
   0x058   HOP_DEFAULT   RW      [23:0] in correction units. Reset 0
   0x05C   HOP_DELAY     RO      [23:0] hop delay in use, in correction units
   0x080   PHASE_ERR     RO      [31:0] last e_full, signed fine steps
   0x084   PERIOD_INT    RO      integer part of the period word last staged
   0x088   PERIOD_FRAC   RO      [23:0] fraction of the period word last staged
   0x08C   INTEG         RO      [31:0] I, signed, P units
   0x090   FREQ_EST      RO      [17:0] y, signed, LSB 2^-28
   0x094   ARRIVAL       RO      [31:0] A, signed fine steps
   0x098   PHASE_STATUS  RO      [7:0] ACTIVE, [15:8] RUNNING, [23:16] FAULT_IN (synchronized
                                 inputs)
   0x09C   FAULT         W1C     [NPH−1:0] fault latches
   0x0A0   MISS_CNT      WC      [15:0] saturating
   0x0A4   CRC_CNT       WC      [15:0] saturating
   0x0A8   CODE_CNT      WC      [15:0] saturating
   0x0AC   WINREJ_CNT    WC      [15:0] saturating
   0x0B0   SEQJUMP_CNT   WC      [15:0] saturating
   0x0B4   TDCMISS_CNT   WC      [15:0] saturating
   0x0C0   CAP_TS        RO      [31:0] timestamp of the captured frame
   0x0C4   CAP_SEQ       RO      [7:0] sequence, [8] CORR_VALID of the captured frame
   0x0C8   CAP_ERR       RO      [31:0] e_full of the captured frame
   0x0E0   EVENT         W1C     sticky events, bit numbers below
   0x0E4   EVENT_EN      RW      interrupt enables. Reset 0
   0x0FC   VERSION       RO      [15:8] MAJOR 0, [7:0] MINOR 9 (release 0.9)
   ======  ============  ======  ========================================================

The gain registers hold values per 2^L periods, which the servo normalizes by
the delay of each frame (section 6.2), so one pair of gains serves every M and
every position in a chain. The reset acquire pair (Kp_r = 1, Ki_r = 1/4)
places the loop poles at 0.58 to 0.69 per frame at M = 8 and M = 16 and keeps
them at or below 0.962 over the supported range. The reset track pair (Kp_r =
0.195, Ki_r = 0.005) gives the per-period gains of 0.00609 and 0.000156 at M =
16 with a frame reported within 15 periods of its boundary, and places the two
slow poles at 0.94 to 0.96 per frame at M = 8 and M = 16.

13.3 Events
-----------

Events are sticky bits in EVENT. Each is set by the condition in the table
and cleared by writing 1. ``irq_o`` is the registered OR of EVENT & EVENT_EN,
so it follows a change by one cycle.

.. table:: Events

   ===  ==========  ============================================  ================================
   Bit  Name        Set when                                      Reads set from
   ===  ==========  ============================================  ================================
   0    LOCK        ACQUIRE moves to TRACK                        D + 24 of the locking update
   1    HOLDOVER    HOLDOVER is entered                           D + 2
   2    LOS         LOS is entered                                D + 2
   3    SEQ_JUMP    a sequence jump is accepted                   D + 2
   4    CMD_APPLY   a phase-count change applies                  B + 3
   5    CMD_LATE    a command or active-count mismatch applies    B + 3
                    late
   6    CMD_DROP    a pending command is dropped on a sequence    the cycle after CMD_STATUS
                    jump                                          shows the frame's command
                                                                  (section 8.1)
   7    AXIS_ERR    a duty beat with phase index NPH or more is   the cycle after the beat
                    dropped
   8    FAULT       a fault latch is set                          n + 3 or n + 4, n the cycle
                                                                  in which ``fault_i`` rises
   9    CRC_ERR     a frame fails its CRC                         R + 2
   10   CODE_ERR    a frame has a code violation, is truncated    R + 2
                    or is malformed
   11   WIN_REJ     a CRC-valid SYNC frame falls outside its      R + 3
                    window
   12   TDC_MISS    a leading edge has no TDC report              R + 2
   13   CAP         the capture registers were loaded             the cycle after the load
                                                                  (section 13.4)
   14   CAL_DONE    a hop calibration run completes               the cycle after the run
                                                                  raises it (section 12.3)
   15   CAL_FAIL    a hop calibration run fails                   the cycle after the run
                                                                  raises it (section 12.3)
   16   ILOCK       the gate interlock drops an edge              the cycle in which the edge
                                                                  would have been driven
                                                                  (section 3.2)
   17   MISS        a window ends without an accepted frame       D + 2
   ===  ==========  ============================================  ================================

The last column gives the first cycle in which EVENT reads the bit set. R is
the cycle in which the frame is reported (section 4.3), D the cycle of the
window's decision (section 6.1) and B the first cycle in which STATUS.SEQ
reads the sequence of the boundary. A W1C of the bit or a write of the
event's counter in the cycle before meets the event as section 15 lists. The
counter of an event reads its new value from the same cycle as the bit.

13.4 Counters and capture
-------------------------

Counters increment by one per occurrence and hold at 0xFFFF. A write to a
counter clears it. When an increment meets the clearing write in one cycle,
the counter reads 1 afterwards.

The capture registers CAP_TS, CAP_SEQ and CAP_ERR are loaded together, in one
cycle, from the servo update of an accepted frame while EVENT.CAP is clear,
and loading sets EVENT.CAP. The load takes place at the end of cycle D + 18 of
an update in TRACK or HOLDOVER and of cycle D + 19 of an update in ACQUIRE,
where D is the window's decision (section 6.1). Software reads the three and
then writes 1 to EVENT.CAP to arm the next capture.

14 Reset
========

There is one clock domain and one reset. ``rst_ni`` resets every register of
the block, including every control state, so nothing depends on initial
values. While ``rst_ni`` is low and in the first cycle after its release, the
outputs are as listed below. No port accepts a transfer in that time.

.. table:: Outputs in reset

   =================  =====================================================
   Output             Value
   =================  =====================================================
   prdata_o           0
   pready_o           0
   pslverr_o          0
   irq_o              0
   s_axis_tready_o    0
   up_rx_en_o         0
   dn_rx_en_o         0
   up_tx_o            0 (idle)
   dn_tx_o            0 (idle)
   gate_strobe_o      all 1
   gate_level_o       all 0
   gate_fine_o        all 0
   =================  =====================================================

The gate values switch every delay-line cell off at every clock edge during
reset and at the first edge after release, so a leg that was on when reset was
asserted does not stay on. After release the block is in OFF, so the gates
stay forced off until it is enabled and locked.

15 Requests that meet
=====================

The outcome of each case in which two requests meet on one register or
resource is listed below.

.. table:: Meeting points

   =====================================  ==============================================
   Case                                   Outcome
   =====================================  ==============================================
   APB write at a commit point            the commit samples the old value; the new
                                          value applies from the next commit point
   duty beat at a commit point            the same as an APB write
   two duty beats for one phase before    the later beat wins
   a commit point
   W1C of an event in the cycle it is     the event stays set
   set again
   counter write in the cycle it          the counter reads 1
   increments
   capture load and W1C of EVENT.CAP in   the load happens and EVENT.CAP stays set
   one cycle
   command and sequence jump in one       the pending command is dropped with
   frame                                  CMD_DROP, then the frame's command is armed
   CTRL.EN cleared with a command or a    both are dropped without an event (section
   late change pending                    8.2)
   command whose S equals the sequence    applies at that boundary (not late)
   of the boundary still ahead
   command armed in the first cycle in    applies at that boundary, with CMD_LATE
   which STATUS.SEQ reads its S           (section 8.2)
   late active-count change and a         the late change is applied first and the
   command due at one boundary            command after it
   forwarded frame and calibration        the forwarded frame goes first, the request
   request on dn_tx                       follows after the minimum gap, and a request
                                          never delays a forwarded frame
   fault and a pending edge in one cycle  the force wins and the edge is discarded
   software recalibration during a        ignored; the run in progress completes
   calibration run
   START in the cycle in which a run      a new run starts, with the values of
   raises its event                       CAL_CTRL in that cycle
   frame on dn_rx between exchanges       ignored, no retry is used
   write of FAULT while the input is      the latch stays set
   still high
   write of FAULT in the cycle in which   the commit still finds the latch set, and
   a commit point ends or the cycle       the phase starts at a later valley
   before                                 (section 11)
   synchronized fault input rising in     the phase does not start at that valley,
   the cycle in which a commit point      although its latch is set only in the next
   ends                                   cycle
   write of PHASE_CFG.BASE in the cycle   the plan uses the old BASE, and the new one
   of a plan's record (section 8.1)       applies from the next plan
   write of PHASE_CFG.BASE while plans    the active phases move to their new targets
   re-spread                              at T >> 6 per period, and the phases that
                                          the write makes active start no earlier
                                          than period k_w + 1, once every active
                                          phase sits at its target (section 8.1)
   P_NOM write that shortens the period   the phase leaves out valleys until its last
   to at or below the offset of a phase   valley lies before the reference valley
                                          that starts the next one (section 7.3)
   duty beat in the cycle of a fault or   the beat is staged as in any other cycle. A
   while a phase is forced off            fault, LOS, OFF or a cleared GATE_EN leaves
                                          the staged duties unchanged
   clearing CTRL.EN during a servo        the update is abandoned and the state goes
   update                                 to OFF. A frequency step or an acquire
                                          step is abandoned when the state reads OFF
                                          before its step cycle S. When OFF begins
                                          in S, S + 1 or S + 2, the carrier still
                                          moves by the step, and no calibration run
                                          starts
   write of a gain, I_MAX, P_NOM or       the update in progress may use the old or
   RECIP during a servo update            the new value of each field; the next
                                          update uses the new values
   write of LOCK during ACQUIRE           the update in progress may use the old or
                                          the new value of each field; the next
                                          update uses the new values
   =====================================  ==============================================

16 Latencies and limits
=======================

The fixed latencies and the programming limits are collected below.

.. table:: Fixed latencies

   ======================  ========  ===================================================
   Name                    Cycles    Meaning
   ======================  ========  ===================================================
   TDC_LATENCY             2         transition cycle to TDC report
   SYNC_STAGES             2         synchronizer depth on lines and faults
   RX_HOLD                 8         receiver held on after the window closes
   COMMIT_LEAD             32        phase commit point before its valley
   REF_LEAD                48        reference commit point before its valley
   SERVO_MAX_CYCLES        64        window decision to staged period word
   FAULT_OFF_CYCLES        6         fault input rise to forced-off gate ports
   LOS_OFF_CYCLES          4         cycle before the LOS decision to forced-off gates
   CAL_HOLD_CYCLES         1024      upstream receiver hold after a CAL_RESP or
                                     CAL_FOLLOWS
   ======================  ========  ===================================================

.. table:: Programming limits

   ====================================================  ============================
   Rule                                                  Reason
   ====================================================  ============================
   P_NOM_INT between 2·(COMMIT_LEAD + REF_LEAD)·2^F and  commit points of one period
   2^PERIOD_INT_W − 1                                    must not overlap the next
   DT_H + DT_L + 2·MINP < T / 2                          room for a pulse and a gap
   GUARD·2^F + W − A ≤ T + 16·2^F                        window opens on time
   W ≥ M·T / 4096 + 3·LOCK_THRESH                        the drift of one frame at
                                                         244 ppm and the loop's move
                                                         after an update stay inside
                                                         the next window
   LOCK_THRESH ≥ 3·σ_e / q                               noise of the phase error,
                                                         σ_e, must not restart the
                                                         lock count or cause re-steps
   M·T > leading-edge chain latency + W                  frames arrive in their frame
   M·T ≥ 2,048 cycles                                    the servo finishes and a
                                                         calibration request fits
                                                         between frames, and the
                                                         loop stays in the range
                                                         of section 6.2
   M·T ≥ 2,048 cycles in a chain of two or more modules  a calibration request fits
                                                         between forwarded frames
                                                         (section 12.3)
   HOLDOVER_LIMIT ≥ 1                                    LOS is reachable
   LOCK_COUNT ≥ 1                                        lock is reachable
   ====================================================  ============================

With the reset WIN.W and LOCK_THRESH the rule on W allows M·T up to 53,248
cycles (111 µs), which is M = 11 at 100 kHz and M = 221 at 2 MHz. The reset
LOCK_THRESH (one coarse step, 32 fine steps at FINE_W = 5) meets its rule at
the end of a four-hop chain, where σ_e is about 400 ps, with margin for the
lock count. An update with \|e\| < 2·LOCK_THRESH moves the next arrival by at
most 2.5·LOCK_THRESH, because the gain per frame is at most 1.25. A larger M
needs a wider WIN.W. The reset gains need no change for any M (section 6.2).
