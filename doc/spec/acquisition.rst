.. ============================================================================
.. acquisition.rst : preamble fold, sync and new-preamble watch
.. ============================================================================

Acquisition
===========

cpd_acq folds the detection events over 9 rate hypotheses, each with its own
NCO, into quarter-slot bins over the 20-slot preamble symbol. The largest
one-slot sum over hypotheses and bins gives the rate and the pulse phase,
which preset the tracking NCO of cpd_track. The unit then counts the slots
of the tracking NCO's Sync symbols, correlates them with the sync marker and
marks the start of the header with a frame pulse. During the payload the
fold runs again, so that the preamble of a new burst ends a burst that
stopped early. cpd_acq is absent in the EN_ACQ = 0 build.

The unit takes the front-end lanes and the time base as cpd_ingest does.
An event presented while the time base reads T is accepted when its window
number equals T mod 8192 and is ignored otherwise. Events presented while
the soft reset is set are ignored. All arithmetic below is in integers on
accepted events, and the NCO formats are those of the timing chapter.

Fold
----

Hypotheses
^^^^^^^^^^

Hypothesis h, for h = 0 to 8, assumes a rate offset of (h − 4)·12.5 ppm.
Its NCO holds a position Φ_h in the 8.24 format and advances by the rate
word R_h at the end of every window. When Φ_h reaches 20 slots, 20 slots are
subtracted. The rate words are listed below.

=== ========= ============ ===
h   Offset    R_h          ΔR
=== ========= ============ ===
0   −50 ppm   0x07FF_E5C9  −6711
1   −37.5 ppm 0x07FF_EC57  −5033
2   −25 ppm   0x07FF_F2E5  −3355
3   −12.5 ppm 0x07FF_F972  −1678
4   0         0x0800_0000  0
5   +12.5 ppm 0x0800_068E  +1678
6   +25 ppm   0x0800_0D1B  +3355
7   +37.5 ppm 0x0800_13A9  +5033
8   +50 ppm   0x0800_1A37  +6711
=== ========= ============ ===

Binning
^^^^^^^

An event at tick τ of a window in which the NCO of hypothesis h reads Φ_h
has the position p = Φ_h + τ·2^20 + 2^19, the same rule as slot assignment.
When p is at least 20 slots, 20 slots are subtracted. The event then adds
one to bin p div 2^22 of hypothesis h, so that each hypothesis has 80 bins
of a quarter slot. Bins are 10 bits wide and saturate at 1023. Every
accepted event of a folded window is added to all 9 hypotheses, up to 8
events a cycle.

Fold timing
^^^^^^^^^^^

A fold starts at a window W0 with every bin zero and every Φ_h zero. It
runs in epochs of 416 windows. The events of the first 320 windows of an
epoch are folded. The remaining 96 windows hold the peak search, during
which events are not folded while the NCOs keep advancing. The outcome of
the search is applied at the first window of the next epoch, W0 + 416 for
the first epoch, as follows.

* No detection. The fold restarts at that window.
* Detection at the end of the first epoch. The second epoch adds to the same
  bins, with the NCOs running on.
* Detection at the end of the second epoch, with the second epoch's own
  signal large enough (see Peak search). The preset is issued in that
  window and the fold stops.
* No detection at the end of the second epoch, or too little signal added
  by it. The fold restarts.

A preset therefore always comes from 640 folded windows, which is 256
symbols at the nominal rate. The second epoch is needed for the rate. A
fold of one epoch finds a preamble that covers only part of it, but
separates the rate hypotheses poorly.

A fold starts in the window after the cycle given in the following table.
The field and the running flag are those of the window descriptor of
cpd_track (o_nco), which describe the symbol that holds tick 0 of the
window. cpd_track presents the descriptor of window w in cycle w + 1,
together with the events of that window, so a fold that starts on the
field or the running flag begins two windows after the first window that
shows it. The fold that starts on the Payload field, and every restart of it
until the field reads None, is the watch of the New-preamble watch section.

============================== ================================================
Case                           Cycle
============================== ================================================
Enable                         First cycle with i_enable high after i_rst_n,
                               the soft reset or a low i_enable
Sync miss                      The cycle of o_sync_miss
NCO stopped during the sync    First cycle after the preset in which the
                               running flag is clear, up to the cycle of the
                               frame pulse
Payload                        First cycle after the frame pulse in which the
                               field reads Payload
Frame ended before the payload First cycle after the frame pulse in which the
                               field reads None, when it comes before Payload
Burst ended                    First cycle in which the field reads None while
                               the watch fold runs
============================== ================================================

A None first read in the last cycle of an epoch restarts the fold, and that
epoch gives no preset. One first read in the cycle of a preset comes after
the fold has stopped, and the preset stands.

In the block, i_enable is high while CTRL.FT_EN is clear, whatever
CTRL.ENABLE holds, because a preamble found during a payload must end that
burst even when bursts are not followed. A write of CTRL.ENABLE therefore
neither starts nor restarts a fold, and the fold that started at the end of
i_rst_n or of the last soft reset runs on. Software that needs a known fold
start writes ENABLE and SOFT_RESET together. When that write is accepted in
cycle X, cpd_acq is held in reset in cycles X+1 to X+16 and the fold starts
in window X+18.

Peak search
-----------

For every hypothesis and for b = 0 to 79 the search forms the one-slot sum
W_h(b), which is the sum of bins b to b + 3, and the eight-bin sum V_h(b),
the sum of bins b − 2 to b + 5, bin numbers taken mod 80. It also forms the
total T_h of the 80 bins. The peak is the largest W_h(b). On a tie the
lowest h wins, and within one hypothesis the first b in the order 2, 3, …,
79, 0, 1. The peak gives the hypothesis h*, the bin b* and the sums
W = W_h*(b*) and V = V_h*(b*).

The background and signal sums are then

   B = T_h* − V

   E = (57·B) div 1024

   S = W − E, or 0 when W < E

B is the background of 72 bins, which is 18 slots, and E is its share in
one slot.

The fold detects a preamble when both conditions hold:

   S ≥ i_det_min

   16·S ≥ i_det_bg_mul·E

The first condition keeps sparse background from passing. The second
scales the threshold with the measured level. The watch fold, which holds
payload, must also meet the watch condition at the end of each epoch, as
given under New-preamble watch.

At the end of the second epoch the fold also needs

   S − S1 ≥ i_det_min

where S1 is the signal S found at the end of the first epoch and S − S1 is
taken as 0 when negative. When the fold detects a preamble but this
condition fails, it restarts as after no detection, because a second epoch
that adds no preamble of its own comes after the marker. The rest of a
preamble after a sync miss is such a case.

Preset
------

A detection at the end of the second epoch presets cpd_track in window
T = W0 + 832, where W0 is the start of the fold. The preset carries the
rate word R_h* and the phase

   P = (Φ_h*(T) − b*·2^22) mod (20·2^24)

which places slot 0 of the preamble symbol at the start of bin b*. The
preset and the values below are given in one cycle.

============== ===== ==========================================================
Port           Width Content
============== ===== ==========================================================
o_acq_preset   1     Pulse in the cycle in which the time base reads T
o_acq_rate     32    R_h*
o_acq_phase    32    P, below 20 slots
o_new_preamble 1     With o_acq_preset, for a preamble found during a
                     payload (below)
============== ===== ==========================================================

The sync threshold is set at the preset as

   G = max(S − S1, S1)

   Y = max((G·i_sync_floor + 7·B) div 1024, (B·i_sync_bg_mul) div 1024 + 8)

saturated to 10 bits, with S1 and S − S1 as in the Peak search section. G
is the signal of one epoch of preamble. When the preamble starts within the
first epoch, the second holds more of it and G = S − S1. When it ends
within the second epoch, the first holds more of it and G = S1, which keeps
Y at the level of the burst. A fold that outlives its preamble then ends in
a sync miss instead of a frame pulse on the header or payload that follow.
B covers 18 slots over 256 symbols, so
(7·B) div 1024 is the background expected in the 31 marker slots of one
correlation (31/4608 is close to 7/1024).

The first term places Y a fraction of the marker signal above the
background, which every alignment of the correlation collects whether or
not it meets the marker. The second term sets Y when the measured signal is
small, as after a detection on background alone. Its constant 8 keeps Y in
the far tail of the background match when the background is low, where a
multiple of it alone would fall to one or two photons. With the default
i_sync_bg_mul, one correlation of background alone reaches the second term
with a probability below 1.1·10⁻⁵ at every nb up to 0.2 per slot, and
below 10⁻⁶ at nb = 0.05. With no background the second term is 8, and the
first keeps a partial match one symbol early from passing.

Sync
----

Correlation
^^^^^^^^^^^

After the preset, cpd_track runs symbols of field Sync on the preset NCO,
which its loop corrects. cpd_acq follows the window descriptor of cpd_track
(o_nco) and assigns every accepted event to a slot of the tracking NCO by
the slot assignment rule of the timing chapter, including the rule for
positions past the symbol length. The counts of the 16 data slots of every
Sync symbol saturate at 15. Sync symbols are numbered from 0, and c_k[j] is
the count of data slot j of Sync symbol k, zero for k < 0.

The correlation of symbol s is

   D(s) = c_{s−30}[T_0] + c_{s−29}[T_1] + … + c_s[T_30]

where T_i is entry i of the sync marker table, so that D(s) is the match of
marker symbols 0 to 30 ending at symbol s. Marker symbol 31 is left out.
Its pulse (slot 3) is complete only 17 slots before the header starts,
which is too late to place the frame pulse.

D(s) is evaluated for the first window of symbol s whose tick-0 position
lies at slot 10 or later. Slot 9, which holds the pulse of marker symbol 30,
is then complete. The sync is found at the first s with D(s) ≥ Y.

Frame pulse
^^^^^^^^^^^

Let u be the first window whose tick-0 position lies at slot 14 or later of
the found symbol s, a position in symbol s + 1 counting as 20 or more.
i_acq_frame (o_acq_frame here) and o_sync_found are asserted in the cycle in
which the time base reads u + 2. The window u + 2 then begins between slots
10 and 19 of marker symbol 31, so the next symbol to begin, header symbol 0,
begins in it or later, as the Acquisition preset section of the timing
chapter requires. After the frame pulse the unit waits for the payload.

The frame pulse does not restart the loop of cpd_track. Its integral and
the error average A run on from the preset, so the frame pulse by itself
does not change o_lock. The locked count and the gain stage restart at
header symbol 0, as the Gain schedule section of the Slot Assignment and
Tracking chapter gives.

Sync miss
^^^^^^^^^

When D(s) stays below Y for Sync symbols 0 to i_sync_window − 1,
o_sync_miss is asserted in the cycle in which the time base reads v + 2,
where v is the window in which the last of them is evaluated. A new fold
starts in the next window. cpd_ctl counts the miss and stays in its search
state.

When the NCO of cpd_track stops after the preset and before the frame pulse
(loss of signal, or a stop from cpd_ctl), the sync search ends without a
pulse. The new fold starts in the window after the first cycle whose window
descriptor has the running flag clear. A sync that was found but whose
frame pulse was still due is dropped in the same way. A stop in the cycle
of the frame pulse still lets the pulse out, and the fold starts as for
any other stop.

New-preamble watch
------------------

The watch fold starts cleared on the Payload field (see Fold timing), so
that no preamble energy of the current burst carries into it. It then runs
as during the search, and restarts at an epoch end without a detection as
the search does. A preamble found by this fold is reported on
o_new_preamble with its preset, and cpd_ctl ends the burst with a truncated
record. The unit then searches for the new burst's sync marker as after any
preset.

When the frame ends before its payload (a header error, a stop from
cpd_ctl), the fold starts again as the Fold timing section gives. When the
field reads None while the watch runs (loss of signal after the declared
payload or before it, a stop from cpd_ctl), the watch fold restarts with
cleared bins as the search for the next burst. No fold that holds payload
is therefore judged after its burst has ended. A new preamble that had
begun before the field read None loses the windows folded so far, which is
at most the loss-of-signal delay of the Slot Assignment and Tracking
chapter.

Scrambling of the user data keeps regular data, all-zero data included,
from producing the long runs of one PPM symbol that would look like a
preamble.

Watch condition
^^^^^^^^^^^^^^^

While the watch runs, a detection at the end of either epoch needs two
conditions besides those of the search:

   16·S ≥ T_h*

   k·S ≥ G, with k = 4 in the first epoch and k = 2 in the second

T_h* is the total of the 80 bins of the peak hypothesis h*. G is the burst
signal of the preset that started the current burst (see Preset), the same
value that set its sync threshold. G is held from that preset to the next.

Random payload does not fold flat. The data slots of one fold fill
unevenly, and more so when few symbols are folded (256 at M = 16, 32 at
M = 128), so the search condition passes a few epochs in 100 of a payload.
Both watch conditions are ratios, which makes the decision independent of
the signal level. A preamble puts nearly all of its signal in one slot,
while a payload spreads it over the data slots. The first condition holds S
against every event of the fold and rejects payload on dim links, where the
background sets S. On bright links one slot of a payload fold can hold more
than 1/16 of the events at M = 64 and 128. The second condition rejects it
there, because S of a payload stays a small fraction of the signal that the
preamble of the same burst gave in one epoch.

The first epoch is judged as well, because a first epoch of payload that
passed the search would let a second epoch at the start of a new preamble
give a preset only about 130 symbols into that preamble, too early for the
search window to reach the marker. With k = 4 the first epoch passes when
it holds about 80 windows of preamble or more. That is the worst alignment
of the Timing budget section, so the budget holds for a new burst as well. A new preamble has
filled at least about 400 of the 640 folded windows at the end of its
second epoch, against 320 for G, so the watch finds a new burst down to
about 0.4 times the ns of the current one, less the spread of the sums.

The following table gives the margins of the watch at the brightest and
the dimmest tested level. They come from the reference over the cases of
the watch set (see Acceptance results), each judged with G from the
reference preset of its first burst. The payload margin is the least factor
by which S of a watched epoch of payload would have to grow to meet the
watch condition, whether or not the search condition passes that epoch. The
preamble margin is the least factor by which S of a new preamble at its
preset could shrink before the watch would miss it.

================== ============== ===============
Link               Payload margin Preamble margin
================== ============== ===============
ns = 12, nb = 0.05 2.41           2.84
ns = 1, nb = 0.2   1.17           2.33
================== ============== ===============

At the dimmest level the search condition rejects all of those payload
epochs as well. The payload margin is also 1.27 at ns = 1 and nb = 0.05,
and at least 1.33 at every other tested level.

Settings
--------

The settings come from registers of cpd_ctl. They are sampled at the end of
every peak search (i_det_min, i_det_bg_mul, i_sync_floor, i_sync_bg_mul)
and at the preset (i_sync_window). The defaults below meet the acquisition
targets at ns = 2 and nb = 0.05.

=============== ===== ======= =================================================
Port            Width Default Meaning
=============== ===== ======= =================================================
i_det_min       12    32      Least signal S for a detection
i_det_bg_mul    8     16      Signal against background E, in sixteenths
i_sync_floor    8     116     Sync margin against G, in 1/1024
i_sync_bg_mul   8     14      Least sync threshold against B, in 1/1024
i_sync_window   10    400     Sync symbols searched after a preset
=============== ===== ======= =================================================

With the defaults, the first term lies about halfway between the expected
match of the background alone and that of the full marker. The correlation
is evaluated up to about 300 times before the marker arrives, so Y must
also lie far into the Poisson tail of the background match. The following
table gives Y and the expected matches at two levels, as means over the 8
cases of each level in the watch set (see Acceptance results), taken from
the reference by make acq-acceptance. The background over the marker is
7·B/1024, and the full marker match is the best D(s) on the preset NCO.

================== ===== ====================== ===================
Link               Y     Background over marker Full marker match
================== ===== ====================== ===================
ns = 2, nb = 0.05  30.5  1.5                    59
ns = 1, nb = 0.2   20.4  6.4                    31
================== ===== ====================== ===================

A threshold of half the marker signal alone, without the background, falls
to about 14 at ns = 1 and nb = 0.2, and the background alone crosses it in
most bursts before the marker arrives. The second term takes over from the
first when the signal estimate is small, and at ns = 1 from nb of about
0.18 on, where its constant adds about one count.

Timing budget
-------------

The preamble is found in the first or the second epoch that it covers,
depending on how much of the first one it fills. In the worst alignment
the first epoch folds about 80 windows of preamble, just too few for a
detection, and the preset comes 96 + 832 windows after that. This is about
1,010 windows, or 403 symbols, after the preamble starts, which leaves at
least 109 preamble symbols for the tracking loop to settle before the
marker arrives. The earliest preset comes about 220 symbols into the
preamble, so a search window of 400 Sync symbols reaches past the marker in
every case.

Acceptance results
------------------

The acceptance run (make acq-acceptance) sends 200 bursts at ns = 2 and
nb = 0.05, with rate offsets drawn across ±50 ppm and burst starts drawn
across the fold epochs, and 200 stretches of background alone at nb = 0.05,
each 1,500 symbols long. The reference folds and searches as this chapter
states and correlates the marker on the preset NCO without loop
corrections. The RTL runs with cpd_ingest and cpd_track. Each of its presets
is checked bit for bit against the reference, and each frame pulse against
the sent timing. The results are given in the following table.

========= =============================== ==========================
Run       Frame locks within the preamble False syncs
========= =============================== ==========================
Target    At least 198 of 200             At most 1 of 200
Reference 199 of 200                      0 of 200
RTL       200 of 200                      0 of 200
========= =============================== ==========================

The presets came between preamble symbols 216 and 384. The rate error of
the preset was 16 ppm at the median and 62 ppm at most, because quarter-slot
bins separate neighbouring hypotheses only weakly over 256 symbols. The
tracking loop takes up the rest in the RTL runs. The one reference miss has
no loop to follow its rate error. make test runs the first 8 bursts and 8
background stretches of the same sets through the RTL.

make test also sends one burst with 8,000 random payload symbols at
M = 16, and one at M = 128, for each of 4 seeds at ns = 2 and nb = 0.05.
The watch must report no new preamble in any of them.

For the same seeds it sends one burst of one codeword at M = 16 and one at
M = 128 that ends at its declared length, where the testbench stops the NCO
as a stop from cpd_ctl would, followed 0 to 200 slots later by a new burst
(test-acq-follow16 and test-acq-follow128). The watch fold restarted as the
search when the field read None, and in all 8 runs the search found and
framed the new burst, with its preset between preamble symbols 327 and 335.

make test also sends bursts of two or three codewords at M = 16 and ns = 8
or 12 that end at their declared length, for 4 seeds each. At these levels
the search condition alone often passes a fold that holds the end of the
payload, and its second epoch would then give a preset with S − S1 near 0.
The restart of the watch fold when its burst ends, the S − S1 rule and the
sync threshold from G prevent this. The cases of the following table check
them, and all of them passed.

======================= ====================================================
Target                  Case and result
======================= ====================================================
test-acq-end_*          3,000 windows of background alone at nb = 0, 0.02
                        and 0.05 after the end. No preset followed in the 12
                        runs.
test-acq-next_*         A new burst at nb = 0.02, 2,000 to 11,200 slots after
                        the end. The watch fold restarted as the search when
                        the testbench stopped the NCO, and the search found
                        and framed every new burst of the 16 runs, with its
                        preset between preamble symbols 229 and 284.
test-acq-weaker_*       One codeword at ns = 4 or 8, stopped at its declared
                        length, and 0 to 200 windows later a new burst at
                        ns = 2 and nb = 0.05, which must be framed with its
                        preset within the 403 preamble symbols of the Timing
                        budget. The 8 presets of the new bursts came between
                        preamble symbols 260 and 326.
test-acq-weakerlos_ns4  As test-acq-weaker_* at ns = 4, but the testbench
                        does not stop the NCO, so loss of signal ends the
                        first burst unless the new one comes first. In 3 of
                        the 4 runs the search found the new burst after the
                        loss of signal, and in one the watch found it. The
                        presets came between preamble symbols 285 and 321.
test-acq-tail           A preamble that fills the first epoch of a fold and
                        ends within 20 windows of its second. No preset came
                        in the 4 runs.
test-acq-hdrtail_ns4    A fold that starts 160 to 200 windows before the
                        preamble ends at ns = 4, so that the header, 12 of
                        whose 16 bits are zero, lies in its second epoch.
                        Each of the 4 runs gave a preset with Y from G = S1,
                        and its sync search ended without a frame pulse when
                        loss of signal stopped the NCO.
test-acq-floor_*        ns = 0.5 at nb = 0 and 0.02, so that the second term
                        of the sync threshold can decide. The 11 presets gave
                        Y = 8 at nb = 0 and 9 at nb = 0.02, equal to the
                        reference. The second term exceeded the first in 7
                        of them and equalled it in the others.
======================= ====================================================

Each fold start of the Fold timing section is checked through the preset
that follows it, whose window and phase depend on the start window. The
directed cases include i_enable low for 40 cycles during the first fold,
and a burst that ends in its preamble after the preset, so that the NCO
stops on loss of signal during the sync. In every framed burst the first
Payload window must begin within the first 8 slots of payload symbol 0 of
the sent timing. In the directed cases at ns = 2, o_lock must be set at
the frame pulse and stay set for the 4 cycles after it.

The watch set of make acq-acceptance covers M = 16, 32, 64 and 128 at
ns = 1, 2, 4, 8 and 12, each with nb = 0.05 and 0.2. For each of these it
sends one burst whose declared payload of whole codewords, at least 8,000
random symbols, is watched to its end, and one burst cut 1,500 to 3,000
symbols into its payload and followed, after a gap shorter than a loss of
signal, by a new burst at the same level. The first kind must give no new
preamble, and the second must give a frame lock on the new burst. Every
preset is checked against the reference as above. make test runs 8 of
these cases.

In the RTL run all 80 cases passed, and 38 of the new bursts were found by
the watch. In the other two (M = 16 at ns = 1 and 4, nb = 0.05), cpd_track
had ended the cut burst on a loss of signal first, and the search that
restarted on the None found the new burst, with its preset at preamble
symbol 355 and 360. At every level the least preamble margin of the RTL
runs was within 0.03 of that of the reference.

Ports
-----

The ports of cpd_acq are listed below, apart from i_clk, i_rst_n, i_srst_nxt
and the settings above.

=============== ===== ========================================================
Port            Width Content
=============== ===== ========================================================
i_fe_valid      8     Front-end lane valid
i_fe_ts         8×20  Front-end timestamps
i_timebase      32    Time base from cpd_ctl
i_enable        1     Acquisition enabled (forced timing clear)
i_nco           –     Window descriptor of cpd_track (o_nco)
o_acq_preset    1     Preset pulse to cpd_track
o_acq_rate      32    Preset rate word
o_acq_phase     32    Preset phase
o_acq_frame     1     Frame pulse to cpd_track
o_sync_found    1     Sync found, with the frame pulse
o_sync_miss     1     Sync not found within i_sync_window symbols
o_new_preamble  1     Preset from a preamble found during a payload
=============== ===== ========================================================

Resets
------

i_rst_n, the soft reset and a low i_enable return the unit to its idle
state. No event is folded or counted there and no output pulse is given.
