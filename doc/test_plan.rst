Test plan
=========

The harness drives the block through its ports and compares every completion with a
transaction-level reference model. Behind the ports it carries models of the NAND channel,
the LDPC decoders and the channel sequencers. This plan fixes those models and the way
each target of the requirements is measured. The models live
in ``dv/harness`` (``qlc_channel.h``, ``ldpc.h``) and their own tests run with
``make harness-tests``.

Channel model
-------------

Every cell of a wordline holds one of 16 states, and its threshold voltage is drawn from
a Gaussian in DAC steps. The data is scrambled, so the state of each cell is a uniform
draw from a hash of the seed, the address and the block's erase count. Codeword ``k``
(0 to 3) of a page is made of cells ``k*n`` to ``k*n + n - 1`` of the wordline, with ``n``
the codeword size in bits. An erase writes new data and clears the retention.

Fresh states
~~~~~~~~~~~~

State 0 is the erased state. The page bits follow an inverted binary-reflected Gray code,
so the erased state reads all ones.

===== ====== ====== ====== ====== ============ =============
state LSB    CSB    MSB    TSB    mean (steps) sigma (steps)
===== ====== ====== ====== ====== ============ =============
0     1      1      1      1      -8           8.00
1     1      1      1      0      36           5.04
2     1      1      0      0      72           5.08
3     1      1      0      1      108          5.12
4     1      0      0      1      144          5.16
5     1      0      0      0      180          5.20
6     1      0      1      0      216          5.24
7     1      0      1      1      252          5.28
8     0      0      1      1      288          5.32
9     0      0      1      0      324          5.36
10    0      0      0      0      360          5.40
11    0      0      0      1      396          5.44
12    0      1      0      1      432          5.48
13    0      1      0      0      468          5.52
14    0      1      1      0      504          5.56
15    0      1      1      1      540          5.60
===== ====== ====== ====== ====== ============ =============

Read level ``L`` lies between states ``L`` and ``L + 1``. Its default position is the
fresh minimum-error point, rounded to a whole step: 18, 54, 90 and so on in steps of 36
up to 522. A read at offset ``o`` senses level ``L`` at its default position plus ``o``,
and a SENSE adds its transient delta to every level of the page. The level map that
firmware loads is this one:

========== ======================= ========================================
page type  levels                  bit going upward through the level
========== ======================= ========================================
0 (LSB)    7                       1 to 0
1 (CSB)    3, 11                   1 to 0, then 0 to 1
2 (MSB)    1, 5, 9, 13             alternating, starting 1 to 0
3 (TSB)    0, 2, 4, ... 14         alternating, starting 1 to 0
========== ======================= ========================================

A page bit is the erased state's bit, flipped once for each of the page's levels that
the cell voltage lies above. Offsets that cross two levels are allowed and handled the
same way.

Retention law
~~~~~~~~~~~~~

Each block has a retention value ``r`` (dimensionless, 0 after an erase), which the
harness sets. With ``g = ln(1 + r)``, the mean of state ``s`` moves by

* ``-30 * (s / 15) * g * F + J(s) * min(g, 1)`` for ``s`` from 1 to 15,
* ``+2 * g * F`` for the erased state,

where ``F = f_block * f_zone * f_wordline``. The factors are uniform draws from a hash of
the seed and the address: ``f_block`` is ``1 +- 0.15`` per die and block, ``f_zone`` is
``1 +- 0.06`` per die, block and zone, and ``f_wordline`` is ``1 +- 0.02`` per wordline.
``J(s)`` is a uniform draw in ``+-1`` step per die, block and state, so the per-level
minima do not lie exactly on one line. Every programmed sigma grows by the factor
``1 + 0.10 * g``.

A block has 64 wordlines in four zones of 16 (zone boundaries 16, 32 and 48), which
firmware loads into the zone boundary registers.

Wordline profile
~~~~~~~~~~~~~~~~

The model can add a within-zone wordline profile, which is off unless a run names it. With
the profile on, ``F`` of wordline ``w`` is multiplied by

``p(w) = 1 + 0.30 * (2 * w / 63 - 1)``

so the shift grows linearly from 0.70 times its value at wordline 0 to 1.30 times at
wordline 63. We chose a straight line because the interpolation is linear, and a slope of
0.30 because it moves the shift by about 14% from the first to the last wordline of a zone
of 16, which is about the spread that the per-zone variation (``1 +- 0.06``) already gives
between zones. Flat zone offsets then lose about as much inside a zone as the cache already
absorbs between zones. The shape and size were fixed before the interpolation RTL was
written and are not tuned from results.

Only the ``warm_cache_profile`` runs (the spread runs among them), the interpolation tests
that name it, and the model check of the profile under Warm cache use the profile. Every other run keeps it off and
keeps its settings and figures.

Higher states lose more charge, so every level of a page moves down, roughly in
proportion to ``L + 0.5``. The minimum-error offsets at the measurement settings, with all
variation factors at 1, are these:

===== ========================================================================
``r`` minimum-error offsets of levels 0 to 14 (steps)
===== ========================================================================
1     0, -2, -4, -5, -6, -8, -9, -10, -12, -13, -15, -16, -17, -19, -20
3     0, -4, -7, -10, -13, -15, -18, -21, -24, -26, -29, -32, -35, -37, -40
5     -1, -5, -9, -13, -16, -20, -23, -27, -31, -34, -38, -41, -45, -48, -52
===== ========================================================================

Temperature
~~~~~~~~~~~

Cell threshold voltages fall as the die warms, and a cell that stores more charge falls
further. The model can move the mean of state ``s`` by ``a_s * (T_read - T_prog)`` steps,
where ``T_read`` is the die's temperature at the read and ``T_prog`` the temperature at
which the block was programmed. The sigmas do not change. Each die has a temperature that
the harness sets together with the die's ``DIE_TEMP`` byte, and each block a program
temperature, both 25 degrees C unless a run sets them.

The coefficients are zero unless a run names the effect, so every other run reads exactly
as before. The temperature runs use these:

* ``a_0 = -0.020`` steps per degree for the erased state, which holds no stored charge and
  moves least;
* ``a_s = -(0.040 + 0.080 * s / 15)`` for ``s`` from 1 to 15, from -0.045 for state 1 to
  -0.120 for state 15.

We sized them against the hard decoder. A TSB page whose levels all read 3 steps off
their minimum-error points, at a sigma of about 6 steps, already has 0.3% of its bits
wrong, the most that the decoder corrects. Over the 60-degree swing of the runs below,
level 14 moves by about 7 steps and level 7 by about 5, so a warm cache without
compensation misses visibly. At ``r`` = 5 and the runs' hottest read (30 degrees above
``T_prog``), level 14 reaches about -56 steps, which keeps all but the most aged blocks
inside the 7-bit offset field.

The minimum-error point of level ``L`` lies between states ``L`` and ``L + 1``, where
their two densities are equal. Setting the derivative of their difference to zero gives its
movement per degree as the mean of ``a_L`` and ``a_(L+1)``, weighted by
``(P_L - m_L) / sigma_L^2`` and ``(m_(L+1) - P_L) / sigma_(L+1)^2``, with ``P_L`` the
level's default position, ``m`` the fresh means and ``sigma`` the fresh sigmas with the read
noise. Firmware loads this movement, times 64 and rounded with halves away from zero, as the
coefficient ``k_L``:

===== ========================================================================
level 0 to 14
===== ========================================================================
k_L   -2, -3, -3, -4, -4, -4, -5, -5, -5, -6, -6, -6, -7, -7, -8
===== ========================================================================

The weights change a little with retention, and rounding ``k_L`` to a 64th loses up to half
a 64th of a step per degree. The model check under Temperature compensation below measures
the movement on the channel model.

Per-plane shift
~~~~~~~~~~~~~~~

A read names a block and the plane that the block lies in. Dies that keep offsets per
plane do so because the planes of one die need different offsets, so the model can give
each plane its own share of the retention shift. With the per-plane shift on, ``F`` of a
read on plane ``p`` of die ``d`` is multiplied by

``f_plane(d, p) = 1 + 0.10 * v``

with ``v`` one of -1, -1/3, +1/3 and +1. Each die holds each of the four values once, in
an order drawn from a hash of the seed and the die, so every die has one plane at each
of the factors 0.90, 0.967, 1.033 and 1.10.

We chose a fixed spread over an independent draw per plane because a draw would leave some
dies with their planes close together. One set of offsets would then serve the whole die,
and a run would measure less of the feature. The size comes from the hard decoder. A TSB
page whose levels all read 3 steps off their minimum-error points already has as many
errors as the decoder corrects (see Temperature). Level 14 moves by about 20, 40 and 52
steps at ``r`` = 1, 3 and 5, so planes next to each other in the order need level-14
offsets about 1.3, 2.6 and 3.5 steps apart, and the outer two about 4, 8 and 10 steps
apart. A read at the offsets of another plane then fails often at ``r`` = 3 and 5, while
the most shifted plane at ``r`` = 5 stays well inside the 7-bit offset field.

The blocks of one multi-plane read lie in different planes and so have different numbers,
and their factors ``f_block`` already differ at random. The plane factor adds a part that
is the same on every block and wordline of a plane, as a plane that sits nearer the
die's edge would show.

The shift is off unless a run names it, so every other run reads exactly as before. The
multi-plane warm-cache runs and the top-level tests that name it turn it on. Its size and
spread were fixed before any result of the multi-plane RTL was seen and are not tuned from
results.

The model check ``test_plane_shift`` in ``make harness-tests`` measures the shift on the
channel alone. With the shift off, the four planes of a block must share their state
means. With it on, every one of the first 128 dies must hold each factor once, and every
plane must take each factor on some die. At each of ``r`` = 1, 3 and 5 the check takes 24
dies, with one block number on all four planes so that only the plane factor differs,
and requires that:

* the summed minimum-error offsets of each plane move by its factor, within the bound of
  the wordline profile's check;
* level 14 of the planes with the smallest and the largest factor needs offsets at least
  2 steps apart at ``r`` = 1 and 5 steps apart at ``r`` = 3 and 5, on every die;
* a TSB codeword of the most shifted plane decodes at its own minimum-error offsets on
  every die, and at ``r`` = 3 and 5 fails on most dies at the offsets of the least
  shifted plane.

It gave these figures:

========= ======================= ===================== ===================================
setting   level 14, outer planes  level 14, next planes TSB codewords read at the other
                                                        outer plane's offsets that decode
========= ======================= ===================== ===================================
``r`` = 1 4.0 steps (least 3)     1.3 steps             24 of 24
``r`` = 3 7.9 steps (least 7)     2.6 steps             0 of 24
``r`` = 5 10.4 steps (least 9)    3.5 steps             0 of 24
========= ======================= ===================== ===================================

Read noise
~~~~~~~~~~

A cell's voltage is its state mean plus its programmed deviation (fixed until the next
erase) plus read noise with a sigma of 1.5 steps. The read noise is drawn from a hash of
the address and a nonce that the harness passes with each read. The harness gives every
SENSE of one soft step the same nonce, so that the senses see one voltage per cell, as
the exact LLRs below assume. Every other op gets a new nonce.

Minimum-error offsets
~~~~~~~~~~~~~~~~~~~~~

The minimum-error offset of a level at an address is computed from the Gaussians, with
the read noise added to each state's variance. It is the whole offset in -64 to 63 that
minimizes the expected fraction of cells misread across that level by all 16 states,
ties going to the smaller magnitude. It depends on the die, block and wordline, not on
the page type or codeword.

Marked pages
~~~~~~~~~~~~

The harness can mark a wordline erased or program-interrupted. Its pages then read all
ones or all zeros. Both are codewords of the LDPC code, so the decoder models pass them
with no corrected bits, and the block must classify them from the ones count.

LDPC code and decoders
----------------------

The code is a quasi-cyclic LDPC code with a base matrix of 16 rows and 144 columns and
circulant size ``Z``. Each base column holds 4 circulant permutation matrices and each
base row 36, so the design rate is 128/144 (0.889). ``Z`` is 256 for the 36,864-bit
codeword and 32 for the 4,608-bit codeword of the fast tests. Because every row has even
weight, the all-ones word is a codeword.

The base matrix is generated by the ``LdpcCode`` constructor with the seed
``0x52524D4C44504331``. The constructor places the four circulants of each column on the
rows with the lowest weight so far, breaking ties on row-pair overlap and then on a
splitmix64 draw, and draws each shift from the same generator, rejecting any shift that
closes a four-cycle. The same routine and seed give the code at every ``Z``.

There is no encoder. The channel model writes scrambled random data, and the decoder
models decode the error pattern (read bits XOR written bits) against the all-zero
codeword. For a linear code and a decoder whose updates are symmetric in the sign of the
input, this gives the same result as decoding the read word against the written
codeword. The only approximation is that the written data of a real page would be a
codeword, where ours is random. Scrambled codewords look random to the channel, so we
accept this.

Decoding is layered normalized min-sum in integer arithmetic, with a normalization of 3/4
and a cap of 20 iterations. It stops as soon as every check is satisfied. A hard input
whose initial syndrome weight exceeds a third of the checks fails at once, with zero
iterations, because min-sum never converges from there on this code. The results are
exact and repeat from run to run and across threads.

========================== ===========================================================
result                     meaning
========================== ===========================================================
pass                       every check satisfied within the cap
corrected bits             decoded bits that differ from the hard input
initial syndrome weight    unsatisfied checks of the hard input, before iterating
iterations                 iterations run
miscorrected               passed onto a codeword other than the written one
========================== ===========================================================

A syndrome-only decode returns the initial syndrome weight, and the ones count comes from
the channel read. The soft decoder takes one 4-bit LLR per bit, positive meaning that a
0 is more likely. The hard decoder corrects every pattern of 0.3% random errors in our
tests and none at 1.5%. The time of one full-size decode is measured by
``make harness-tests`` (about 20 ms for a failing decode at the cap and 4 ms for a
passing one at 0.6% errors, on one thread). The harness spreads decodes
over the machine's cores with the models' thread pool.

Firmware tables of the measurement runs
---------------------------------------

The measurement runs load one retry table for every page type, a valley direction and a
soft-sense table. A table step is a scalar shift ``t`` (the offset of level 14), and
level ``L`` reads at ``round(t * w(L) / 32)``, rounding halves away from zero.

The valley direction is the team direction with three fraction bits, ``7 w(L) / 32``
rounded to the nearest eighth, halves away from zero, in the level map's valley weights.
The sign of each page type's weights makes a positive valley shift lower that page's ones
count on this channel. Level 7 of the LSB page lowers the ones count as it moves down, so
its weight is negative. The CSB, MSB and TSB pages toggle at several levels, and moving
all of them down raises their ones count, because their highest level misreads the most
cells. Their weights are positive. A valley shift of one moves level 14 by 7 steps, about
the distance between two table steps.

======================== ==========================================================
table                    values
======================== ==========================================================
weights ``w(L)``         0, 3, 6, 8, 10, 12, 14, 17, 19, 21, 23, 25, 28, 30, 32
valley weights (eighths) 0, 5, 11, 14, 18, 21, 25, -30, 33, 37, 40, 44, 49, 53, 56
retry steps              ``t`` = -8, -14, -20, -27, -34, -41, -48, -56
valley search            5 probes, spacing 1, 7 steering reads, first jump 2 and
                         largest jump 2 spacings (``VALLEY_CFG`` = 0x02027115)
saturation threshold     1,850 per codeword of the fixed set (``VALLEY_SAT``)
legal range              -64 to +63 steps on every level, the whole 7-bit field
sense deltas             -12, -6, 0, +6, +12 steps (bins 0 to 5)
step budget              8
temperature coefficients zero, except in the temperature runs (``k_L`` under Temperature)
======================== ==========================================================

Every run, not only the measurement runs, sends its levels through the harness's own
SET_OFFSETS templates, and each of their level fields carries the whole legal range of -64
to +63: 8-bit two's complement for the LSB page, 8-bit sign and magnitude for the CSB and
TSB pages, and 7-bit two's complement shifted left by one for the MSB page. The TSB field
was 7-bit sign and magnitude, which stops at -63, so a TSB level at -64 reached the die as
-63, an offset other than its step's. We widened that field to 8 bits rather than narrow the
legal range of the TSB levels to -63 to +63. It is one width in one template, no run's level
map changes, and the range in the table above holds on every level. Narrowing would have
changed the level map of every run that loads -64, made the TSB levels the one exception to
the table and moved where the block clamps. The block's saturation of a narrow sign and
magnitude field is still exercised by the command builder's unit tests, which load random
templates. The reference model compares each READ with the offsets that the template can
carry, as the interface allows, so the harness's die model also fails a run when a level
that a job's SET_OFFSETS writes differs from the offset of that job's step in the model.
A firmware whose legal range and templates disagree then fails every run that reaches the
offset.

The measurement firmware loaded a legal range of -60 to +60 until the valley search
started at the last table step. With it, ``recovery`` recovered 98.63% of the failing
codewords at ``r`` = 5, on the RTL of the steering search that started at the best step.
In each of the jobs that lost codewords, the search clamped level 14 at -60 while its
minimum-error offset lay between -60 and -64. The channel model has no narrower limit
than the offset field, so the range now covers the field.

Sequencer model
---------------

Each channel sequencer buffers one descriptor per die and returns one status per op. In
the random fault tests each op suffers at most one fault, drawn with these rates. The
measurement runs use none.

================ ======= ===========================================================
fault            per op  behaviour
================ ======= ===========================================================
stall            2%      the op completes only after an extra 1 to 256 cycles
timeout          0.5%    no status ever returns
corrupt status   0.5%    the status returns with a wrong check byte
late status      0.5%    a correct status returns between one and two op timeouts
                         after issue
================ ======= ===========================================================

A decoder model never writes the buffer or reports after the decode deadline of its
DATA_OUT. In the random fault tests 0.5% of decodes report in the last microsecond before
that deadline, so their results often meet a job that has moved on or been aborted.

``decode_before_status`` runs in both builds. It teaches a key on each of dies 1 to 120
by a table step 1 pass and then sends background hits of those keys in bursts, whenever a
tag is free, with up to 240 jobs live and ``m_op`` always ready. Statuses return 2 to 20
cycles after their op. The decoder reports 1 to 30 cycles after the DATA_OUT status, and
for a quarter of the DATA_OUTs 1 to 8 cycles after the DATA_OUT, mostly ahead of its
status. Every hit must complete OK at its first read with read count 1, send no op
beyond its SET_OFFSETS, READ and DATA_OUT, and leave ``STALE_DECODE`` at zero.

Planes and multi-plane operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness mirrors every value that it writes to ``PLANE_CFG`` and that the block
accepts. With ``independent`` clear, each die of the model holds one set of 15 offsets,
which every SET_OFFSETS and RESTORE writes and every read senses, whatever plane the
descriptor names. With it set, each plane holds a set of its own, and a SET_OFFSETS or
RESTORE writes the plane in its TUSER. The harness's copy of the block's tracker follows
the same rule, so it flags a SET_OFFSETS to a plane that is known to hold its offsets and a
READ, PLANE_READ or SENSE on a plane with a level that the block cannot know.

A PLANE_READ notes its plane and its member's page. A READ senses every noted plane and
its own, each at that plane's offsets, and clears the notes. A DATA_OUT transfers its own
plane's page from the last READ. The die model fails the run on any of these:

* an op other than a PLANE_READ or READ between a PLANE_READ and its READ, such as a
  SET_OFFSETS;
* a PLANE_READ of a plane already noted, or a READ of a noted plane;
* a PLANE_READ while ``independent`` is clear;
* a DATA_OUT of a plane that the last READ did not sense, or of another page than the one
  sensed there;
* one multi-plane operation whose members are bound to different table banks, and any op
  whose template bytes differ from the template of the bank that its job is bound to;
* a READ at which a plane that it senses holds offsets other than the step offsets of the
  job that reads that plane.

The last check is the one the harness made for every READ before, that no read happens at
other offsets than its step's, now taken on each plane. A failed or unanswered op, a
die-invalidate and a reset clear the notes, because the die is reset after them.

Every run that sets ``independent`` loads a PLANE_READ template into each bank that it
loads. Its slots are a constant, the four row address bytes (which carry the plane, block,
wordline and page type), the plane byte, the die's index on its channel and a second
constant. Other runs leave the template unwritten, so that their bring-up keeps its timing.
A PLANE_READ takes 4 to 24 cycles, as a SET_OFFSETS does, and the READ that ends a
multi-plane operation takes the time of one READ, because the planes are sensed together.

Dispatcher model
----------------

The harness sends a single read as a packet of one, with ``s_req_tlast`` set. The
dispatcher model can also send packets of reads of one page on several planes. Its traffic
places block ``b`` in plane ``b mod 4``, so a stripe is the four blocks ``4s`` to
``4s + 3`` of a die and a packet reads one block of the stripe in each plane it names.

A packet of the random traffic is a single read half of the time. Otherwise it draws its
size from 2 to 4 reads, equally likely, and its die, stripe, wordline, page type and host
bit once. Its reads name distinct planes in a
random order, each with its own tag and codeword mask, and follow each other back to
back. The last read carries ``s_req_tlast``. Inside a packet the model adds these
events, each drawn per read of the packet:

===================================== ======= ==============================================
event                                 rate    form
===================================== ======= ==============================================
short pause                           5%      1 to ``gap`` - 1 idle cycles before the read,
                                              none when the gap is 1 or less
long pause                            3%      ``gap`` (at least 1) to ``gap`` + 8 idle
                                              cycles, which end the packet before the read
read that does not fit                10%     another die, wordline, page type or host bit,
                                              or a plane that an earlier read of the packet
                                              named, one of the five equally likely
abort                                 3%      an abort before the read, of an earlier read
                                              of the packet or of another live tag
duplicate tag                         2%      a read whose tag is live, an earlier read's
                                              tag or another's
bad request                           1%      a request of a reserved kind before the read
===================================== ======= ==============================================

One packet in 20 leaves ``s_req_tlast`` clear on its last read and is followed by a long
pause, so that it ends at its gap. One in 50 ends with an abort that carries
``s_req_tlast``. ``gap`` is the value that the harness wrote to ``PLANE_CFG``.

The dispatcher's own runs send 400 reads of this traffic to 16 dies and 7 stripes per die,
whose blocks are aged from 0 to 40, with the per-plane shift on. ``dispatch_random`` sets
``independent`` and takes ``gap`` from its seed (16, 1, 0, 3 or 40), ``dispatch_wide``
leaves ``independent`` clear, and ``dispatch_faults`` adds four times the plan's fault
rates. Each fails unless more than 100 reads complete OK, and with ``independent`` set
unless at least 20 multi-plane operations and 10 reads taken singly occur, or with it clear
when any read groups.
The pauses count cycles from the previous handshake, and the reference model takes the
packet's end from the handshakes themselves, so a low ``s_req_tready`` that stretches a
pause is judged as the block sees it.

Reference model of multi-plane reads
------------------------------------

The reference model follows every transfer on ``s_req`` at its handshake, whatever its
kind and whether or not it is dropped, and keeps packets and groups exactly as the
interface states them:

* a packet ends at a transfer with ``s_req_tlast``, when the next transfer comes more
  than ``gap`` cycles after the last one (a gap of 0 taken as 1), and at reset;
* the first accepted read of a packet without ``s_req_tlast`` opens a group when a slot
  is free, and a later accepted read joins it when the group is open and the read has the
  first member's die, wordline, page type, host bit and bank and a plane that no member
  has;
* the group closes at the end of its packet and at its fourth member;
* dropped reads, aborts and reads that do not fit are never members;
* every accepted read of a packet that is taken singly counts in ``COUNTER 28``, except the
  first accepted read of its packet when it carries ``s_req_tlast``;
* with ``independent`` clear no read forms a group and ``COUNTER 28`` stays at zero.

A slot is held from the read that opens its group until the group has closed and then
either the status of its last DATA_OUT has been taken on ``s_opst`` or no member is left.
Intake takes a freed slot back a cycle or two later, which the ports do not show, so the
model counts a slot freed in the last 8 cycles as either held or free. A first read that
meets 128 held slots for sure is taken singly with its packet, and one that meets fewer
for sure opens a group. A read in between leaves its packet open. The model then accepts
its reads grouped or single and allows ``COUNTER 28`` the difference.

Each member's ladder is the ladder of a single read. Its first step is the group step, so
the model checks the offsets of the plane that the member reads, its DATA_OUT's masks and
step number and its completion as it does for a single read's first step, and every later
step as a single read's. From the ops on ``m_op`` the model also checks the order of the
group step:

* SET_OFFSETS of members in their order of arrival, all before the group's first
  PLANE_READ;
* no PLANE_READ before the group has closed;
* PLANE_READs for the members but the last in order of arrival, then a READ for the last,
  each member with its own plane;
* then one DATA_OUT per member of the operation, in the same order;
* a group left with one member reads as a single read, with SET_OFFSETS, READ and
  DATA_OUT.

The ports do not show when the group is picked, because a group that needs no
SET_OFFSETS holds its die with no op outstanding. A member whose abort or deadline comes
before the group's first op on ``m_op`` may therefore have left the group or stayed in
it. The model accepts both, and checks that a member that left sends no op of the group
step and completes ABORTED or DEADLINE, and that one that stayed completes only after its
DATA_OUT's decodes. A member whose abort or deadline comes after that first op must stay
to the end of the group step, and its ops must follow.

The model ends a group step as the interface says for each error:

* an op error ends the step of every member in it whose DATA_OUT status has not returned
  OK, which must complete OP_ERROR, and a timeout those members with OP_TIMEOUT;
* a member whose DATA_OUT had gone out before the error must not complete before that
  DATA_OUT's decodes have reported or timed out;
* a member that joined within 8 cycles of the failed op's status may have reached the
  scheduler after the step ended, so it may complete with the error or run its first step
  as a single read, and a member that joined after a timed-out op went out may complete
  OP_TIMEOUT because its die is out of service;
* a die-invalidate, which a test reports through the harness, taints the group step. A
  member whose DATA_OUT has not gone out repeats its first read at the same offsets as a
  single read, a member whose DATA_OUT is outstanding repeats it after that DATA_OUT's
  decode deadline, and a member whose DATA_OUT status returned OK goes on with its ladder.

With ``independent`` set, the harness's tracker copy keeps every plane apart. A RESTORE of
a plane is an error when every level of that plane is known to be zero, and RESTOREs of one
die with no other op between them must name increasing planes.

The model's packets and groups are checked on their own by ``test_packets`` in
``make harness-tests``, which feeds it transfers at chosen cycles: groups of two to four,
every kind of read that does not fit, a transfer exactly ``gap`` cycles after the last one
and one a cycle later for gaps of 16, 3 and 0, dropped requests and aborts inside packets,
``s_req_tlast`` on an abort, a fifth read, a read of the other bank, 128 held slots and the
return of one, the order checks of a group step, aborts before and after its first op and
an op error with a member that joined just before it.

``COUNTER 27`` is counted from the ports, one for every READ that follows a PLANE_READ on
its die. ``COUNTER 28`` comes from the model, with the open packets as slack. Both are read
at the end of every run that checks its counters.

Two further checks run in every test. A group member must complete within its time budget
plus twelve ``OP_TIMEOUT`` periods, ``PLANE_CFG.gap`` cycles, one decode timeout and 1 µs,
which replaces the bound of a single read for it, and its completion after an abort must
come within the same twelve op timeouts, gap and decode timeout. The harness also keeps,
for each group, the handshake of the read that closed it by ``s_req_tlast`` or as its
fourth member, the first ``m_op`` handshake of its group step, and whether every member hit
the cache while the die was idle, from which the latency tests take the packet latency
(see Latency).

Measuring the targets
---------------------

Every measurement run uses channel seed 1, the tables above, a trust threshold above any
correct decode in the run, and no faults. A miscorrection counts as a failure in every
figure. The harness knows the written data, so it marks a hard pass as a miscorrection
when the decoder model converged onto another codeword, and the figures drop that
codeword from the completion's pass mask.

Each figure has a long run in ``make measure`` and a short run of the same code in
``make test``. The short run holds its smaller sample to the same target.

The decoder models answer a fixed number of cycles after their DATA_OUT, while every
deadline and timeout of the block counts microseconds. A run therefore sees decode
deadlines only as long in cycles as the chip does when it ticks the microsecond every
320 cycles (``USEC_DIV``), as the block does at 320 MHz. Every run that measures a target
does so. The fault tests keep a microsecond of 32 cycles, so that op timeouts, decode
deadlines and time budgets fall within short runs.

==================================================== ======================
runs                                                 cycles per microsecond
==================================================== ======================
``recovery``, ``recovery_short``                     320
``warm_cache_profile``, ``warm_cache_profile_short`` 320
``warm_cache_profile_flat``                          320
``warm_cache_profile_spread``                        320
``warm_cache_profile_spread_flat``                   320
``valley_accuracy``, ``valley_accuracy_whole_short`` 320
``valley_first_pass``, ``valley_accuracy_short``     320
``warm_cache``, ``warm_cache_short``                 320
``warm_cache_temp``, ``warm_cache_temp_short``       320
``warm_cache_temp_flat``                             320
``table_recovery``                                   320
``latency_full``, ``latency``, ``latency_quiet``     320
``latency_behind_*``                                 320
``interp_latency``                                   320
``soft_ingress_full``, ``soft_ingress``              320
``warm_cache_planes``, ``warm_cache_planes_short``     320
``warm_cache_planes_wide``                           320
``plane_latency_full``, ``plane_latency``            320
``plane_member_bound``                               320
``throughput``                                       32
every other top-level test                           32
==================================================== ======================

``throughput`` holds every status back and counts the cycles in which ``s_req`` refuses
a read, so no time limit of the block is reached. ``soft_ingress_full`` and ``soft_ingress``
keep the soft tests' deadlines in microseconds at the block's own microsecond, so they are
ten times longer in cycles than in the other soft tests and no readout reaches them.

Latency
~~~~~~~

Latency is the number of cycles from the ``s_req`` handshake of a read to the first
``m_op`` handshake that carries its context. It is recorded for every read that hits the
history cache while its die is idle, under background op traffic on other dies. Every
such read must meet 10 cycles. The run holds at least 1,000 such reads.

The ``latency_behind_*`` runs in ``make test`` hold hits to the same bound while first
steps of other dies wait in the block. Keys of 32 dies are taught by a table step. In each
round six reads of other idle dies and then a hit on its idle die are offered on seven
consecutive cycles, with ``m_op`` always ready, and the next round follows as soon as the
last one is taken, so ``s_req`` is busy on every cycle. ``latency_behind_first`` sends
background misses that pass at their first read to dies above the keys' dies, and
``latency_behind_host`` sends host reads that hit or miss. The ``_low`` forms place the
other dies below.

A multi-plane read is one request, so its latency runs from the handshake of the read that
closes its group (its ``s_req_tlast`` read or its fourth member) to the first ``m_op``
handshake of its group step, and is 0 when that op went out before the close. It is
recorded for groups whose members all hit while their die was idle, and every such group
must meet 10 cycles. A group closed by its gap or by a transfer that is not a member has no
bound of its own and is not recorded.

The packet runs are ``plane_latency_full`` in ``make measure`` (1,000 groups, 36,864-bit
codewords) and ``plane_latency`` in ``make test`` (100 groups). Each sends packets of four
hits to idle dies whose planes already hold the entries' offsets, so the first op is
usually a PLANE_READ that has to wait for the close. In three packets of four a read of
another idle die sits inside the packet, after its first read and without
``s_req_tlast``, and is taken singly, and
single reads and background misses on dies 64 to 127 arrive between packets. The single
reads that hit are held to their own 10 cycles in the same run.

Throughput
~~~~~~~~~~

All 128 dies are kept busy with ops whose status is held back. The dispatcher then
offers a new read on every cycle. From the end of the reset sweep until the contexts run
out, ``s_req`` must accept on every cycle that offers a read with a free tag.
``plane_throughput`` repeats this with ``independent`` set and the 128 free tags sent as
packets of one to four reads back to back, so groups open, fill and close on every cycle.

Recovery
~~~~~~~~

The recovery run ages blocks to ``r`` = 1, 3 and 5, in that order, and reads random
addresses with all four codewords, every page type equally often. Each zone is read once,
so every first read misses the cache and uses the default offsets. A codeword fails at
default offsets when its first decode fails. It is recovered when it passes, trusted, at
a table step or in the valley search, before any soft read or XOR recovery. The run
collects at least 700 failing codewords at each setting, and at least 99.5% of them must
be recovered at every setting.

The run uses the build without soft read and XOR recovery, where the ladder ends after
the valley search, so every codeword in a completion's pass mask passed in a hard step.
The long run is ``recovery`` and the short run ``recovery_short``, which reads 16 zones at
``r`` = 5. The ``table_recovery`` run reports the same figure in the same build with the
valley search turned off, for information.

The settings were chosen with the models alone. ``make harness-tests`` checks that most
codewords fail at default offsets at each setting and that at least 99.5% of the failing
ones decode at their minimum-error offsets. That check draws its own codewords, and in the
recovery run at ``r`` = 5 one codeword decoded in only 0 of 8 reads at its minimum-error
offsets, so the check does not show that every codeword of the run can be recovered. At ``r`` = 5
about 4% of them pass at no table step, so the valley search is exercised.

With ``RRM_RECOVERY_TRACE`` set to 1, the recovery run and the warming reads of the
profile runs print every job that loses a codeword step by step to the standard error:
the offsets of each step, the channel's page error rate there, the metric, disparity and
decode of each codeword, the channel's minimum-error offsets, and for each lost codeword
8 decodes at those offsets and 4 at every second shift of the team direction from -72 to
-20, each with a read-noise draw of its own. Set to 2, it prints every job that searches.

Warm cache
~~~~~~~~~~

A zone is warmed by one read of each of the four page types at one wordline of the zone,
run after the block reaches its retention setting. A zone counts as recovered when at
least one of its warming reads completed OK, trusted, after more than its first read,
which wrote that page type's offsets into the entry. A warming read that passes at the
defaults writes nothing.

The measured reads go to other wordlines of every recovered zone, only after every
warming read of the zone has completed, with random page types. Every other read takes
one codeword (a 4 KiB host read) and the others all four. Every measured read counts,
whatever its page type and whether it hits or misses. A read decodes on the first read
when it completes OK at its first step, trusted and without a miscorrection. At least 90%
of the measured reads must, at each of ``r`` = 1, 3 and 5, with at least 500 measured
reads per setting and fewer recovered zones than cache entries. The harness also reports
the one-codeword and four-codeword figures apart.

The run loads the measurement firmware with the valley search on and uses the build
without soft read and XOR recovery, which never take part in a first read. The long run
``warm_cache`` recovers 64 zones per setting and reads each 16 times. The short run
``warm_cache_short`` uses 6 zones and 12 reads per zone.

With the wordline profile on, the same measurement is run as ``warm_cache_profile``
(long) and ``warm_cache_profile_short`` (short), with the same zones, reads and target and
with ``INTERP_CFG`` at 0x203: ``enable`` and ``edge`` both set and ``min_conf`` at its reset
value of 2. Reads in the outer halves of zones 0 and 3 then extrapolate, and every other read
off a centre interpolates. Every zone of a warmed block is warmed, so that each read has a
neighbour entry, and each zone is read once more at its centre wordline after its warming
reads, so that a first-read pass confirms the entry and its confidence reaches 2. These
confirming reads are not measured. The harness reports beside it, for information, the same
run with both bits clear (``warm_cache_profile_flat``, ``INTERP_CFG`` at 0x200).

The profile runs set ``WL_LAST`` to 63, so the zone centres are wordlines 7, 23, 39 and
55. We warm whole blocks and send every warming read and every confirming read to the
zone's centre wordline. The confirming read takes all four codewords and a page type
whose warming read wrote the entry. Blocks are warmed, up to eight at a time, until the
setting has as many zones with an entry as ``warm_cache`` measures (64, or 6 in the short
run), and only those zones are measured. Their measured reads go to the other 15
wordlines of the zone at random, with page types and codeword masks chosen as in
``warm_cache``. The short run needs 60 measured reads per setting. The flat run differs
from ``warm_cache_profile`` only in ``INTERP_CFG``.

A profile run with ``enable`` set fails at a setting at which no measured read
interpolates, and one with both bits set fails at a setting at which no measured read
extrapolates, because the figure would then not measure the feature. At each setting the
harness reports, from the reference model, how many measured hits interpolate toward the
zone below and above, how many extrapolate from the zone below and above, how many first
reads are prediction clamps, and the first-read rate of the reads whose first read moved off
the zone's entry. The measurement firmware's legal range is the whole 7-bit field, so only
an extrapolated read can be clamped in these runs.

We do not repeat the run with ``enable`` set and ``edge`` clear. It takes as long as the
target run, and neither the clamp nor the edge bit changes its reads: an interpolated value
lies between two entries and so within the measurement firmware's legal range. The figure
of release 1.1 stands for it.

The spread runs measure a hazard of edge extrapolation. Each entry is taken as the offsets
at its zone's centre, but an entry taught on one side of the centre holds offsets of that
side, and extrapolation then carries the error further in the wrong direction. ``warm_cache_profile_spread`` (both bits set) and
``warm_cache_profile_spread_flat`` (both clear) differ from ``warm_cache_profile`` in one
respect only: every warming read and the confirming read of a zone go to one wordline drawn
uniformly from the zone's 16 wordlines. The draws come from a generator of their own with
seed 1, in the order in which the zones are warmed, so they do not depend on the test seed
or on the traffic, and both spread runs use the same wordlines. The measured reads go to the
other 15 wordlines of the zone. The entries of a block are all at confidence 1 when its
confirming reads are looked up, so those reads are neither interpolated nor extrapolated, and
they teach and confirm the entry at the drawn wordline as the centre runs do at the centre.
Both spread runs are long runs, reported for information with no target. They fail only when
a measured read count falls short of 500 per setting or, with both bits set, when no measured
read interpolates or extrapolates.

Every value of these runs (the register settings, the wordlines, the seed of the draws and
the counts) was fixed before any result of edge extrapolation was seen and is not tuned from
results. The released runs ``warm_cache``, ``warm_cache_short`` and the recovery and valley
runs keep their settings.

The per-wordline variation means that offsets learned on one wordline do not always fit
its neighbours. ``make harness-tests`` checks on the models alone that the offsets which
recovered one wordline decode another wordline of the zone in at least 90% of cases.

The model check of the profile (``test_wordline_profile``) takes 24 blocks at each of
``r`` = 1, 3 and 5 on the channel with and without the profile. At the first and the
last wordline of every zone, the sum of the minimum-error offsets over the 15 levels must
move by the profile's factor ``p(w)``, within a bound made of half a step of rounding per
level on each channel, one step of state jitter per level times ``|1 - p(w)|`` and a
tenth of a step per level for the unequal loss of a level's two states. Every zone must
also move further down at its last wordline than at its first. For every wordline with a
neighbour, we then compare the interpolation of the minimum-error offsets at the two zone
centres, rounded as the block rounds it, with the flat offsets of the zone's centre. The
interpolation must lie nearer the wordline's own minimum-error offsets, summed over the
levels, on more than half of these wordlines, and its summed error must be lower.

The reference model's first read is checked on its own by ``test_interpolation``. For
several thousand zone configurations (random boundaries and ``WL_LAST`` in a small range, so
that empty zones, zones of one wordline, boundaries out of order and ``WL_LAST`` below
``ZONE2`` come up often) and every wordline up to past ``WL_LAST``, with each combination of
the two bits, the model's neighbour, direction and weight must equal a brute-force search
that finds the zones by scanning the wordlines one by one and forms ``t`` by repeated
subtraction. Two adjacent zones that are not empty never share a centre, because a centre
lies at or below its zone's last wordline, so the rule on equal centres never decides a
pair and no configuration can test it. The
arithmetic is checked at its extremes: entries 127 apart at ``t`` of 15 in both directions
and both signs, exact halves, values past the 7-bit range before the clamp, legal ranges of
one value and ranges that exclude zero, levels of other page types left alone, and the count
of prediction clamps on a hit, a miss and a read at the defaults.

The reference model clamps every first read and the read at the defaults after a failed hit
to the job's bank, and counts a prediction clamp of a first read at its lookup and one of a
read at the defaults from the completion, whose method shows that the step at the defaults
was handed to the scheduler. Every run that checks its counters at the end compares
``COUNTER 26`` with that count. It allows one more for each lookup whose outcomes disagree
on the clamp, and two more for each XOR member read, whose lookup the ports do not show.

Temperature compensation
~~~~~~~~~~~~~~~~~~~~~~~~

The temperature runs measure the warm-cache figure across a change of die temperature.
They are ``warm_cache`` with the channel's temperature effect on and these settings:

* every block of the run is programmed at ``T_prog`` = 40 degrees C;
* dies with an even number are warmed at 10 degrees C and measured at 70, dies with an odd
  number are warmed at 70 and measured at 10;
* ``T_ref`` keeps its reset value of 25, and the bank that the run loads and commits
  carries the coefficients ``k_L`` of Temperature;
* ``TEMP_CFG`` is 0x00001901 (enable set) from bring-up on.

We program at 40 degrees, away from ``T_ref``, because the term knows only the present
temperature. An entry then holds the program temperature's own shift at ``T_ref``, as it
would in a drive. The swing of 60 degrees covers most of an enterprise drive's range, and
going both ways on alternate dies gives terms of both signs in both phases (-15 and +45
degrees from ``T_ref``) and two temperatures in every ``DIE_TEMP`` word. The reset value of
``T_ref`` is as good as any other, because every entry is learned under it.

Each setting warms its zones with every die at its warming temperature, waits for every
warming read to complete, writes all 32 ``DIE_TEMP`` words and the channel's die
temperatures, drains the APB queue and waits 8 cycles, so that every measured read samples
its die's measuring temperature. Zones, reads, page types, codeword masks, what counts as
a recovered zone and a first-read decode, and the target are those of ``warm_cache``: at
least 90% of the measured reads decode on their first read at each of ``r`` = 1, 3 and 5,
with at least 500 measured reads per setting. The long run ``warm_cache_temp`` recovers 64
zones per setting and reads each 16 times, and ``warm_cache_temp_short`` in ``make test``
uses 6 zones and 12 reads per zone and needs 60 measured reads per setting.

``warm_cache_temp_flat`` is the long run with ``TEMP_CFG`` at its reset value
0x00001900, warmed and measured with compensation disabled, for information. It fails
only when a setting has fewer than 500 measured reads. Its coefficients are loaded as in
the other runs, so the two runs differ in the enable bit alone.

At each setting the runs report from the reference model how many measured reads have a
non-zero term on a level of their page type, and how many first reads are prediction
clamps. A run with compensation enabled fails at a setting at which no measured read has a
non-zero term, because its figure would then not measure the feature. The values of these
runs (the coefficients, the temperatures, ``T_ref`` and the counts) were fixed before any
result of temperature compensation was seen and are not tuned from results. Every released
run keeps the effect off and keeps its figures.

The model check ``test_temperature`` measures the effect on the channel model alone. It
takes 24 blocks at each of ``r`` = 1, 3 and 5, programmed at 25 degrees, and finds the
minimum-error offsets of every level at a die temperature of -15 and of 65 degrees. An
offset at an end of the field at either temperature was cut short and is left out, and at
least 48 of the 72 blocks must remain for every level. For every level, the mean movement
over those blocks, in 64ths of a step per degree, must lie within 1 of ``k_L``, and the
offset must move down in every one of them. Half of that bound is the rounding of ``k_L``
and half the change of the weights with retention and the whole-step grid of the offsets.
With the coefficients zero, a read of a die at 70 degrees must give the same bits as at
25. The check also runs the reference model's term ``c_L`` for every coefficient from
-128 to +127 and every difference from -255 to +255 against a floating-point calculation
with its own rounding and saturation, and against worked values at the extremes and at
exact halves of both signs. It checks the model's first read of a hit, of an extrapolated
hit and of a miss, its read at the defaults, the cache update ``v - c`` and the confirm
of ``z``, with a first read past the 7-bit range and an entry of -80, a live job that
keeps its term across writes, the fourth cycle after a write, and the readback of
``TEMP_CFG`` and ``DIE_TEMP``.

Warm cache on multi-plane reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The multi-plane runs measure the warm-cache target on four-plane group reads. They turn on
the per-plane shift, set ``PLANE_CFG`` to 0x00001001 (``independent`` set, ``gap`` 16),
load the measurement firmware with a PLANE_READ template in its bank and use the build
without soft read and XOR recovery, as ``warm_cache`` does.

A stripe zone is one zone of the four blocks of a stripe, all aged to the setting. It is
warmed by four packets at one wordline of the zone, one packet per page type, each with a
read of all four codewords on every plane. A stripe zone counts as recovered when each of
its four planes had a warming read that completed OK, trusted, after more than its first
read.

The measured reads are four-plane packets to the other wordlines of each recovered stripe
zone, sent only after every warming read of the stripe zone has completed, each packet
with a random page type. In every other packet each read takes one codeword, drawn per
read, and in the others all four. Each read of a packet is one measured read, and the
rules of ``warm_cache`` apply to it. At least 90% of the measured reads must decode on
their first read at each of ``r`` = 1, 3 and 5, with at least 500 measured reads per
setting and fewer recovered plane zones than cache entries. The long run
``warm_cache_planes`` recovers 64 stripe zones per setting and sends 4 packets to each
(1,024 measured reads), and ``warm_cache_planes_short`` in ``make test`` recovers 6 stripe
zones and sends 3 packets to each (72 reads), needing 60 measured reads per setting.

From the reference model the runs report, at each setting, how many measured reads ran in
a group of four, in a smaller group and singly. A run fails at a setting at which fewer
than 90% of the measured reads ran in a group of four, because its figure would then not
measure the group read.

For information, ``warm_cache_planes_wide`` is the long run with ``PLANE_CFG`` at its
reset value 0x00001000, so the dies keep one set of offsets, the block ignores
``s_req_tlast`` and every read runs singly. It fails only when a setting has fewer than
500 measured reads. The two runs differ in ``independent`` alone, and the wide run's
channel still has the per-plane shift, because the NAND does not change with the mode.

Both runs report the cost of the measured reads at each setting:

* READ ops per measured read, counting the READs that carry a measured read's context,
  so that a multi-plane operation counts once, and PLANE_READ ops per measured read;
* die busy time per measured read, the cycles from the ``m_op`` handshake of each op that
  carries a measured read's context to the handshake of its status, summed and divided by
  the measured reads.

The values of these runs (the shift, ``PLANE_CFG``, the zones, packets and counts) were
fixed before any result of the multi-plane RTL was seen and are not tuned from results.

Valley accuracy
~~~~~~~~~~~~~~~

The valley search is one-dimensional, so it is judged level by level. Each level of the
job's page type in each valley search is one case. The estimate of a level is the offset
at which the search's final read sensed it, taken from the SET_OFFSETS that preceded that
read. The harness tracks every level of every die from the SET_OFFSETS it decodes, and
reads the die's levels when the READ of the step at the estimate arrives. The block reads
the estimate also where it equals the offsets of a step already read, and its repeat reads
the same offsets, so the repeat adds no case. The case is accurate when the estimate is within 2
steps of the level's minimum-error offset (see "Minimum-error offsets" above) at the
job's die, block and wordline. At least 95% of cases must be accurate, over at least 400
searches.

A case is a search read to its estimate. In the measurement, the harness's decoder models
report every normal decode of the valley stage as failed, with the true initial syndrome
weight and ones count of the read, so that no codeword passes during the search and every
search runs through its steering reads and probes to the estimate and its repeat.
Syndrome-only decodes of codewords that passed before the search still report as they
are, so a search that begins on a pass at the defaults or a table step runs as it does with
the decoders left alone. A codeword that passes at a steering read or a probe in this mode
is a harness error. The block now reads the estimate whatever the decodes of the search,
and a step's metric is the same sum of initial syndrome weights whether a codeword is
decoded normally or syndrome-only, so this mode no longer changes which searches give
cases. It still adds the repeats, which draw read noise of their own.

The cases come from every valley search of the recovery run and from a valley run, which
loads a retry table of the single step ``t`` = -14 (step budget 1) at ``r`` = 3 and 5, so
that most failing reads reach the search. Both run in the build without soft read and XOR
recovery. The long run is ``valley_accuracy`` (512 recovery reads and 256 valley-run
reads per setting, at least 400 searches) and the short run
``valley_accuracy_whole_short`` (16 valley-run reads per setting, at least 24 searches).

For information, ``valley_first_pass`` runs the same reads with the decoders left as they
are. A codeword that passes at a steering read or a probe is decoded syndrome-only from
then on, and the search still goes on to its estimate, so every search gives cases. The
run reports the levels within 2 steps over all its searches and, apart, over those whose
codewords had all passed before the estimate, at the defaults, a table step, a steering
read or a probe. It measures the estimator on the decodes that the block sees in service.
Its short run ``valley_accuracy_short`` (12 valley-run reads per setting) holds its
searches to the 95% target in ``make test``. The earlier runs ``valley_whole_search``
and ``valley_whole_search_clock`` made every decode of the valley stage fail at 32 and at
320 cycles per microsecond. They duplicate ``valley_accuracy`` and were removed.

``make harness-tests`` checks on the models alone that the best shift along the team
direction, found from the exact page error rate, puts at least 95% of levels within 2
steps of their minima at each setting, so the one-dimensional search can meet the target
(every level did in our runs).

Search study on the models
~~~~~~~~~~~~~~~~~~~~~~~~~~

The search values of the measurement firmware were chosen on the channel and decoder
models alone, before the tracker was changed. ``test_valley_study`` in
``make harness-tests`` runs a C++ model of the whole search for
24 addresses per page type at each of ``r`` = 1, 3 and 5, full-size codewords, channel
seed 1 and the legal range -64 to +63. Each job reads all four codewords at the defaults
and at the valley run's table step ``t`` = -14, and its fixed set is the codewords that
fail at the defaults. The model then follows the interface section "Valley search". It
starts at the table step when both reads are saturated, and restarts the running minimum
there, and otherwise at the step with the lower metric. It steers by the secant rule,
with the first jump, the largest jump, the bracket and the saturation threshold, fits
five probes around the running minimum with the first probe on the side of the lower
flanking point, and reads the estimate. It decodes no read after the table step, so a
job that would pass during its search still searches to the end, and jobs that the table
step would pass (most of them at ``r`` = 1) search as well. The test fails when a page
type at a setting lands fewer than 95% of its levels within 2 steps of their
minimum-error offsets. With ``sweep`` as its argument it compares other values on one
shared set of reads.

A decode of the model can miss its deadline, in which case its step has no metric and no
disparity and is treated as the interface section says. The checked search loses no
decode, because the harness's decoders lose none in the measurement runs. They answer 10
to 160 cycles after their DATA_OUT, and at 320 cycles per microsecond a 60 µs decode
deadline is 19,200 cycles, so a report misses it only behind thousands of others at the
decoder port. For information the study also runs the same jobs with every decode after
the first read lost at random at 0.5% and at 5%. A lost probe decode leaves the fit
without a neighbour and the estimate falls back to the running minimum, which is the
main cost.

================= ======= ========== ========== ========== ========== ===============
setting           jobs    LSB        CSB        MSB        TSB        steering reads
================= ======= ========== ========== ========== ========== ===============
``r`` = 1         81      9 of 9     48 of 48   96 of 96   192 of 192 0.00 per search
``r`` = 3         96      24 of 24   48 of 48   96 of 96   190 of 192 1.03 per search
``r`` = 5         96      24 of 24   48 of 48   96 of 96   188 of 192 1.85 per search
================= ======= ========== ========== ========== ========== ===============

The cells give the levels within 2 steps. At ``r`` = 1 the table step is below the
threshold, so the fit starts there and nothing steers. At ``r`` = 3, 72 of 96 searches
start at the saturated table step, and at ``r`` = 5, 95 of 96. Every steering phase ended
below the saturation threshold, and no move needed the bracket. The mean shift at which
steering ended, from the table step, and the shift of the lowest page error from the
study's scan of four addresses per page type were these:

================= ================ ================ ================ ================
setting           LSB              CSB              MSB              TSB
================= ================ ================ ================ ================
``r`` = 3         0.08 (3.81)      -2.00 (-3.62)    -2.55 (-3.44)    -3.12 (-3.75)
``r`` = 5         1.92 (5.12)      -3.58 (-4.69)    -4.42 (-4.94)    -4.68 (-5.50)
================= ================ ================ ================ ================

Steering stops at the first point below the threshold, short of the valley, and the
probes cover the rest. With the start at the best step, the same jobs land 359 of 360
levels at ``r`` = 3 and 358 of 360 at ``r`` = 5. With 0.5% of decodes lost they land
344 of 345, 356 of 360 and 355 of 360 at ``r`` = 1, 3 and 5 (the LSB page at ``r`` = 3
22 of 24, below 95%), and with 5% lost 87.5%, 70.6% and 63.1%.

The sweep over the first jump (1 to 3), the largest jump (2 to 4), the saturation
threshold (1,700 to 1,950 per codeword) and 3 or 5 probes gave these findings:

* The weights need the sign of each page type. With every weight negative, as the earlier
  firmware loaded them, steering moves the CSB, MSB and TSB pages away from the valley and
  the search lands 36% to 69% of their levels.
* With 3 probes the single level of the LSB page lands 46% to 96% of its cases, and with
  5 probes 100% in every combination.
* The threshold between 1,700 and 1,950 changes almost nothing with five probes.
* At ``r`` = 5 the two steps before the search are both saturated, so many of the TSB
  searches (5 of 12 in one sample) steer from the first read at the defaults. Level 14
  then sits more than a state spacing above its valley, and the disparity there is small
  and unreliable. A largest jump equal to the first jump keeps the guard jump in the sign
  of the disparity and carries these searches past the table step (254 of 256 TSB levels
  at 32 reads per page type). A largest jump of 3 lets the secant turn back and lands 227
  of 256 (88.7%). Steering from the job's last step whenever the best step is saturated
  removes this dependence, and landed 252 and 255 of 256 with a largest jump of 2 and 3.
  The interface takes that start, limited to a last step that is a table step with a
  metric.

Valley search at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model predicts every steering read, probe and estimate of a search from
the interface section "Valley search", and the harness compares each READ's offsets and
each completion with it. The model forms the fitted estimate ``t*`` as one quotient and
rounds it once to the nearest 1/16, halves away from zero, as the rule defines it.
Rounding only the correction term and then adding ``c s`` gives a different point when the
quotient ends in exactly a half. The directed cases use synthetic pages in the build without soft
read and XOR recovery: the error weight of a codeword grows with the distance of the
page's levels from a target, and the ones count moves with their distance from a second
target, capped if the case asks for it. They load ``VALLEY_SAT`` = 200 against the 512
checks of a 4,608-bit codeword.

================================= ============================================================
test                              checks
================================= ============================================================
``valley_steering``               secant and guard jumps, a disparity that gives only its sign
                                  (bracket midpoints), a balance while still saturated, reads
                                  used up, a legal range that stops the moves, a bracket
                                  closed to 1/16 (a weight of 63 eighths, so that neighbouring
                                  points read different offsets), a codeword that passes at a
                                  steering read and a job whose last codeword does and then
                                  reads its estimate
``valley_steering_timeout``       a decode that misses its deadline at the second steering
                                  read, and one at the first probe of a page that never
                                  decodes
``valley_start_timeout``          a saturated ladder whose defaults read is lower than its
                                  table step: the search starts at the table step, a decode
                                  of the second steering read misses its deadline, and the
                                  fit's base must lie on the steering line (a table step at
                                  +16, ``VALLEY_SAT`` = 150 and a low slope, so that the
                                  metrics stay apart)
``valley_steering_interrupts``    abort, deadline and an erase notify of the block while a job
                                  steers, then a read of the erased zone
``valley_steering_reset``         a bank commit with new weights while searches steer, then a
                                  reset while they run, an APB read in the first cycle after it
                                  and a search after the reload
``valley_start``                  the valley run's one-step table for every page type on the
                                  channel model with the measurement direction, ``r`` = 5 and 3,
                                  with a search started at the saturated table step for every
                                  page type and one whose defaults read was lower
``valley_repeat``                 a flat page whose estimate is its first failed read: the
                                  estimate is read and repeated, and the job completes
                                  UNCORRECTABLE. A page whose valley decodes fail up to the
                                  repeat passes there, completes OK with method 3, and a later
                                  read of its zone hits at the estimate's offsets
``valley_repeat_interrupts``      both builds: an abort and a deadline while the repeat's READ
                                  is out (the READ's status comes after the completion), and a
                                  die-invalidate of the READ at the estimate and of the
                                  repeat, each read again at the same offsets
``valley_repeat_invalidate_data`` both builds: a die-invalidate while the DATA_OUT of the
                                  read at the estimate or of the repeat is outstanding, each
                                  read again at the same offsets under a new step number with
                                  the repeat still once, and one after that DATA_OUT's status,
                                  which taints nothing
``valley_repeat_soft``            the build with soft read: after a failed repeat, every SENSE
                                  of the soft step is at the estimate's offsets
``valley_after_pass``             both builds, LSB pages that pass 3 steps above their floor: a
                                  pass at each table step 1 to 8 and at the defaults after a
                                  failed hit searches to its estimate and completes OK with
                                  method 3, and a later hit of the zone reads the estimate. With
                                  ``VALLEY_CFG.enable`` clear the same pages complete at their
                                  pass, and the later hit reads the offsets of that pass
``valley_pass_in_search``         both builds: a job whose last codeword passes at a probe, and
                                  two (four codewords and one) whose last codeword passes at a
                                  steering read, go on to the estimate, complete OK with method 3,
                                  and a later hit reads the estimate
``valley_after_pass_faults``      both builds, searches begun on a pass at table step 2: an op
                                  error of a probe's READ and of the estimate's DATA_OUT, an op
                                  timeout of a probe's DATA_OUT, the deadline in a probe's READ
                                  and while the estimate waits for a die that another read holds
                                  complete OK with method 3, every codeword in the pass mask and
                                  no update (a later read of the zone misses). An abort completes
                                  ABORTED, a die-invalidate of a probe repeats it and the job
                                  updates at its estimate, and an erased and a program-interrupted
                                  page end the job ERASED and PROGRAM_INTERRUPTED. A batch of 32
                                  searches whose second probes are held and let go in four waves
                                  after their deadlines have passed reports, for information, the
                                  jobs that completed while they waited for the tracker's
                                  estimate, which the model checks as the other early ends
``syndrome_first_pass``           both builds: a codeword that passes at the first read is
                                  never decoded again, and one that passes later is decoded
                                  syndrome-only, on every DATA_OUT of a mask 0x3 read (one
                                  codeword passing at the first read, one at table step 1) and
                                  a mask 0xF read (two at the first read, one at table step 1
                                  and one at table step 2)
``abort_burst``                   both builds: about 100 reads queued behind six held dies,
                                  2 to 40 on a die, and some 45 aborts of queued jobs taken
                                  in consecutive cycles, in runs in queue order and against
                                  it, with aborts of free tags and repeated aborts, while
                                  eight queued jobs pass their deadlines. Every stopped job
                                  completes once before the release of the dies, ABORTED or
                                  DEADLINE with method 0, no read and no pass, within the
                                  abort bound and without an op. The other jobs complete
                                  normally after the release, and ``BAD_REQ`` and the
                                  completion count match the model, also while the dies
                                  are held
================================= ============================================================

Valley tracker unit test
~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench drives ``rrm_valley`` on its own, with and without the XOR member
contexts, and compares every proposal with a model of the rule in the interface section
"Valley search". The model keeps every record of a job in plain lists. Steering is exact
integer arithmetic in 1/16 shifts as the rule defines it (guard, secant quotient rounded
halves away from zero, bracket midpoint rounded down). The vertex is kept in double
precision for the bound below, and its 1/16 rounding and each level's rounding are done
on exact integers, halves away from zero, before the level is clamped to its legal range.

Every proposal must match the model in generation, kind, fallback and clamp flags and in
all 15 offsets. A fitted estimate must also lie close to the unrounded vertex. For every
level of the page type that is not clamped:

.. code-block:: none

   | offset_L - (base_L + t* w_L) | <= 1/2 + |w_L| / 32

The first term is the rounding of the level to a whole DAC step and the second the
rounding of ``t*`` to 1/16, with ``w_L`` in DAC steps (the field over 8).

The model answers every estimate FINAL, also one that equals the base, a probe, the
running minimum or another earlier step, and counts the estimates that equal an earlier
read of the search for the coverage check.

The stimulus covers the following cases:

* the running minimum over table steps, ties going to the earliest step;
* a positive, a zero and a negative base disparity;
* minima at and beyond the end of the sampled range, so that extension probes follow;
* ``VALLEY_CFG.probes`` from 0 to 7 and ``spacing`` from 0 to 15;
* flat metrics (curvature zero) and minima at a range end when the probes run out;
* narrow legal ranges that clamp probes and estimates at both ends;
* up to 272 jobs interleaved one record per cycle, with random and long ``vprop_ready``
  low periods (200 to 3,000 cycles);
* a new generation on a context while its proposal is still pending;
* a PROBE record with no search in progress, which is answered NONE;
* a reset in the middle of traffic and a START in the first cycle after it;
* steering from saturated starts far below and far above the valley, ending below the
  threshold;
* scripted disparities for a bracket with overshoot and midpoints, equal and nearly equal
  disparities, and the largest jump at both signs;
* a balanced read, steering reads running out, a steering read without a metric and a
  probe without a metric;
* one and four codewords against one threshold, and zero steering reads;
* moves that change no level at both ends of a narrow legal range;
* random traffic on every context with steering on, random steering settings and
  saturated table steps, so that secant divisions queue behind each other.

The centre of a fit is the lowest sampled metric, so its curvature is never negative. The
concave case therefore shows up only as a zero curvature.

Like the policy, the stimulus never has more requests open than there are contexts,
counting the PROBE records that a job still owes. The tracker takes ``VALLEY_CFG`` two
cycles after the START record arrives, and the testbench delays the configuration ports
by the same amount. The test ends with coverage checks on fits, fallbacks, clamps, both
first-probe sides, extension probes, searches of 3, 4 and 5 probes, answers to replaced
generations, long output stalls, steering reads, guard jumps, secant steps, bracket
midpoints and secants inside the bracket, every reason that ends steering, and reads
without a metric at steering reads and at probes. The bound checker adds cover points for
the same steering events.

Soft path unit tests
~~~~~~~~~~~~~~~~~~~~

Two testbenches drive ``rrm_soft`` on its own. The first (``test-soft``, ``test-soft_line``
and ``test-soft_full``) was written with the unit and covers the combiner's forwarding at
one-line codewords, full-rate read-back, refinement order, and timeouts and error
responses in mid-stream. Its sense index cases first fill every slot with all-ones senses,
so that the next owners find bins at the sense count, and then send senses in other
orders (also back to back into one slot), a repeated index right behind the first packet
and later, a lost index 0 followed by a repeat, indices at and above the sense count, an
out-of-range first packet and a repeat in a packet of the wrong length. A job that asks
again while it waits for slots must be granted once, and the job that asked after it
next, because the wait list holds one entry per context. Its random traffic
sends every codeword's senses in an order of its own. The soft checker keeps its own
record of the indices and packets each slot has taken, and asserts that a repeated or
out-of-range index raises exactly one sense error and ends the packet bad, that the first
packet of a grant writes its own bits and nothing else, and that no bin of a slot without
a packet of the wrong length exceeds the number of packets taken. A release, and
separately a refinement timeout, frees the slots of a refining job in each cycle from the
last read-back beat to two cycles past the first table write, and a probe readout must
show the table unchanged up to the first write and fully blended after it. The second (``test-soft_check`` and ``test-soft_check_full``) was
written from the interface sections alone, with a model of its own. It compares every
GRANT, READOUT and RELEASED event, every ``m_llr`` beat with its TUSER, the read-back
bursts and the counters with that model, and sees refined entries through later
readouts. Its memory returns data after up to 80 cycles, with gaps on R of up to 70% and
error responses, and its stimulus includes RELEASE in every phase, refinement timeouts and
reset in mid-traffic. It leaves out the order of ready slots in the readout, the time a
refinement takes, a RELEASE during a sense packet, and sense sequences without index 0.

Soft path
~~~~~~~~~

In the soft run the hard decoder model fails every codeword, so every job reaches the
soft read. The sequencer model keeps ``s_sense`` valid whenever it holds sense data, and
``m_llr`` is always ready. The ingress rate is the number of accepted ``s_sense`` beats
divided by the cycles from the first to the last beat of a window in which all 8 slots
are in use. It must be at least 95%.

The soft decoder model obeys the same deadline rule as the hard one, with the deadline it
receives in ``m_llr`` TUSER compared with ``usec_count``. The directed test ``soft_late_decode`` makes one soft
decode slow, so that it reports and writes the buffer in the last microsecond before its
deadline. The test checks that the job neither completes nor starts XOR recovery on that
buffer before the deadline plus 2 µs.

LLR quantization bound
~~~~~~~~~~~~~~~~~~~~~~

An LLR table entry is 4-bit two's complement, one step being one bit of
``log2(P(0) / P(1))`` as the interface specification fixes it, and firmware programs
values in -7 to 7. The exact LLR of bin ``b`` (the number of senses that read one) is
``log2(P(bit 0, bin b) / P(bit 1, bin b))``, computed in double precision from the
Gaussians for the job's address, the soft step's offsets and the sense deltas. Bins 6
and 7 do not occur with five senses and are programmed 0.

* A programmed entry must be within half a step of the exact LLR, clipped to +-7, at the
  reference address from which firmware computed the table.
* Every LLR on ``m_llr`` must equal the table entry of its bin, with the bin counted by
  the harness from the senses it sent.
* After a trusted soft pass, a refined entry of a bin holding at least 256 cells of each
  decoded bit value must lie between the previous entry and the job's clipped exact LLR,
  widened by one step on each side. An entry of a bin with fewer cells must equal the
  specification's blend of its previous value with the estimate from the cell counts,
  which the harness computes in double precision and allows to round either way within
  0.02 of a half. An entry of an empty bin must not change.

Soft path
---------

The harness models of the soft path sit behind ``s_sense``, ``m_llr`` and ``s_sdec``.
The harness codeword (4,608 bits in the fast tests) is shorter than the block's, so cell
``i`` of a block codeword is harness cell ``i mod 4608`` and the data repeats to fill it.

* The sequencer model answers each soft DATA_OUT with one ``s_sense`` packet of
  ``CW_BITS / 256`` beats, read from the channel model at the die's offsets plus the sense
  delta that the preceding SENSE carried, with the nonce shared by every SENSE of the soft
  step. The DATA_OUT's status follows the packet's last beat. The model idles ``s_sense``
  at random between beats, and on request sends a copy of a packet with an old slot
  generation or a packet that ends early or late. On request it also returns the status
  first and sends the packet at a chosen later cycle, or sends the packet and then a
  failure status a chosen number of cycles later, or no status at all.
* A packet is taken while its slot is held and still waits for senses. The slots of a job
  are held at least until it is aborted, passes its deadline, has an op fail or time out,
  has the status of an op that a die-invalidate met, or reaches the decode deadline of its
  last soft DATA_OUT plus 2 µs, and at most until its
  completion. A packet with a beat in that window may be taken or dropped, so
  ``STALE_SENSE`` is checked against a range. The harness takes such a packet, so that a
  readout it completes is checked in full.
* The harness counts the bin of every cell from the packets the block accepted. Every
  LLR on ``m_llr`` must equal the table entry of its bin, and every packet must carry the
  job's context, generation and soft step, a codeword of the failing set, the codeword's
  buffer address, and a deadline 0 to 2 µs after the slot's last packet plus the
  ``DEC_DEADLINE`` in force when that packet ended.
* The soft decoder model decodes the first 4,608 LLRs with the harness code, writes the
  codeword's data to the buffer model when it passes, and reports on ``s_sdec`` before the
  deadline of the packet, never after it. On request it writes and reports in the last 8
  cycles of the deadline's own microsecond, the latest that the deadline rule allows. No
  job may complete, start XOR recovery or repeat its soft step while a decode of it can
  still report or while LLRs of it on ``m_llr`` can still be decoded in time.
* The grant of slots is not seen at the ports, so the harness takes a job's sense count
  from its SENSEs. The count must be a clamped value of ``SOFT_CFG.senses`` in force at
  some cycle from the end of the job's hard ladder, as the ports show it, to its first
  SENSE on ``m_op``. That span starts no later than the job's request for slots and so
  holds the grant. When one value was in force throughout, the count is known at the
  first SENSE. Otherwise it is fixed at the job's first readout, by which time the step
  has issued every SENSE. A SENSE after a readout of its step, a soft DATA_OUT whose sense
  index is not that of the SENSE before it, and a readout after another number of packets
  are errors.
* The reference model keeps the drain span as the writes of ``DEC_DEADLINE`` set it. The
  completion bound of a job uses the ``DEC_DEADLINE`` of its last DATA_OUT, and a job
  that reached its soft step adds the largest drain span seen since the first op of that
  step and 3 µs.
* A soft die step ends early at a failure status, when the block's timer of an op that
  will not answer fires (taken as ``OP_TIMEOUT`` µs after the op), or at the status of the
  op that a die-invalidate met. Before READOUT (the last slot of the job with all its
  senses) its slots are released, and where a soft DATA_OUT of the step went out, the job
  may not complete, start XOR recovery or repeat before the stop's microsecond plus the
  drain span then in force plus 4 µs, allowing 1 µs. Soft results of such a step, and of a
  step that a die-invalidate discarded, are ignored and are not stale. After a
  die-invalidate the next op of the job must be the repeat's SET_OFFSETS, the repeat must
  carry new slot generations and a step number above the discarded one, and the job may
  not end OK, UNCORRECTABLE or BUS_ERROR, or start XOR recovery, without it.
* The read count of a job that reached its soft step is that of its hard ladder plus one
  for each soft die step that sent an op, the repeats included. A soft step whose last
  status has not yet timed out when its decodes end is no op fault of the hard ladder.
* A job counts in ``SOFT`` at the first op of its soft step, and not again when the step
  repeats, or, when it is stopped without such an op, if the
  stop came after the step that ended its hard ladder. A stop while that step still ran
  leaves it out. The block sees the step end up to 2 µs and a sweep after the harness
  does, and a stop in that window, or a job still waiting for slots, is allowed either
  way.
* A job whose soft step has been dispatched but has sent no op can still be stopped by
  an op timeout on its die, an abort or its deadline. Its completion may then give
  method 4 with the read count and table step of its hard ladder, because a dispatched
  step may count as run, as for a hard step whose READ never issued. The rest of the
  completion is checked by the reference model against the hard ladder, and the job
  counts in ``SOFT``, since it reached its soft step.
* A job enters the soft read only after the reference model's hard ladder has ended
  UNCORRECTABLE. Its SENSEs must read at the offsets of its last hard READ with the sense
  deltas of its bank, in order, and each failing codeword must hold one slot that no other
  live job holds. A slot taken again must carry a new generation.

The refined LLR tables are write-only, so the harness sees them through the LLRs of a
later soft read. After a trusted soft pass each refined entry may take any value within
the LLR quantization bound above, and the first readout that shows it fixes it for later
checks. A refinement can end in three ways:

* it completes and writes every bin,
* it is dropped by its timeout, a RELEASE or an AXI error response, and writes nothing,
* it times out after its write of the eight bins has begun, and writes them all.

The REFINE cannot come before the trusted pass that triggers it, so the refinement timer
cannot fire before ``SOFT_CFG.refine_timeout`` µs after that pass. An OK completion before
then, with no error response on the job's read-back, shows that the table was written, and
the entries take their refined values. Otherwise each entry may hold its old or its
refined value until a readout shows it. Entries are not fixed while a refinement of their
page type may still be writing. The readout can run ahead of ``m_llr``, so a packet may
carry any entry that the table could hold since its first beat. ``REFINE_TIMEOUT`` must
not exceed the number of refinements that ended, or are still open, at least
``refine_timeout`` µs after their trusted pass, and must read zero when there are none.

The tests force hard decodes of chosen codewords to fail, so that the job reaches the
soft read with a known failing set, and switch the valley search off unless it is under
test. They run the microsecond at 32 cycles, so the readout of four codewords under
``m_llr`` backpressure takes about 100 µs, and ``DEC_DEADLINE`` is set to 250 µs (900 µs
where a test holds a job in one phase until its budget runs out).

================================== ===========================================================
test                               checks
================================== ===========================================================
``soft_one_cw``                    recovery with 1, 2 and 4 failing codewords (also
``soft_two_cw``                    ``soft_two_cw`` and ``soft_four_cw``), OK with method 4, and a
                                   read-back of every decoded codeword for refinement
``soft_slots``                     10 jobs asking for more than 8 slots while ``m_cpl`` is held not
                                   ready, no completion passes the held port
``soft_op_timeout``                a SENSE or soft DATA_OUT that times out ends the job OP_TIMEOUT,
                                   and the next soft job gets slots
``soft_bad_packets``               stale packets are dropped and counted, a packet of the wrong
                                   length fails its codeword, raises the sense-error interrupt
                                   and event
``soft_late_decode``               a soft decode that reports in the last microsecond before its
                                   deadline
``soft_missed_deadline``           a soft decode that never reports: no completion and no XOR
                                   access to the buffer before the deadline plus 2 µs, then an XOR
                                   rebuild checked byte for byte
``soft_abort_*``                   abort while the job waits for slots, senses, is read out and
                                   refines (``wait``, ``sense``, ``readout``, ``refine``), with
                                   ``STALE_SENSE`` checked
``soft_deadline_*``                the same four phases ended by the time budget
``soft_release_race``              the last sense packet arrives before, around or after the
                                   release of its slot by the decode timer: taken, it completes
                                   the senses and the job recovers by soft read, dropped, it
                                   counts in ``STALE_SENSE`` and the job ends UNCORRECTABLE
``soft_abort_sense_race``          the same packet around an abort (``soft_deadline_sense_race``:
                                   around the job's deadline)
``soft_stale_wrong_length``        a packet of the wrong length for a slot that the decode timer
                                   released and the next job holds: it counts only in
                                   ``STALE_SENSE``, with no sense error, and the next job
                                   recovers by soft read
``soft_backpressure``              random gaps on ``s_sense`` and ``s_sdec``, ``m_llr`` ready 30% of
                                   cycles
``soft_reset``                     reset during LLR readout, an APB access in the first cycle
                                   after it, then a soft recovery
``soft_ingress``                   the ingress rate target with 8 single-codeword jobs in flight and
                                   refinement off, 40 jobs in ``make test`` and 400 in
                                   ``make measure`` (``soft_ingress_full``)
``llr_bound``                      the quantization bound for a table computed at a reference
                                   address, and the refined entries seen by a second soft read
``soft_lost_senses``               two jobs whose sense packets are lost while every status returns
                                   OK end their soft step, drain included, from 2 to 10 µs and two
                                   context sweeps after twice ``DEC_DEADLINE`` past the last status,
                                   one UNCORRECTABLE without a stripe and one rebuilt by XOR, and a
                                   later job of four codewords gets their slots
``soft_refine_timeout``            refinements against a held memory time out once each, raise the
                                   interrupt and complete OK with method 4, with the slots free and
                                   the table unchanged, then a short timeout on a running memory
``soft_refine_order``              five jobs queue for refinement behind a held memory and are read
                                   back one at a time in the order of their trusted passes, one of
                                   them holding a lower slot than the job before it
``soft_xor_axi``                   refinement and XOR recovery of two stripes share ``m_axi`` under
                                   backpressure and reordering, with the rebuilt buffers compared
                                   and the refined tables read through a second soft read
``soft_deadline_split_readout``    the deadline meets a two-codeword soft step while slot 0 is read
                                   out and slot 1 still waits for senses: the job completes
                                   DEADLINE only once the step has ended
``soft_lost_second_slot``          slot 0's senses arrive after their status and are read out,
                                   slot 1's are lost: no completion and no XOR start while slot
                                   0's soft decode can still report, then the drain ends the step
``soft_drain_span``                the case of ``soft_lost_second_slot`` with slot 0's senses
                                   late in a 250 µs decode window and its decode writing the
                                   buffer at its deadline, and ``DEC_DEADLINE`` lowered to 20 µs
                                   after slot 0's last sense and before the release: no
                                   completion or XOR start before that write, the job moving on
                                   between the timer's deadline plus the model's drain span plus
                                   6 µs and that time plus two sweeps and 4 µs, the completion
                                   bound, and ``SOFT``, ``XOR``, ``STALE_DECODE``,
                                   ``STALE_SENSE`` and ``BAD_SENSE``
``soft_drain_span_twice``          the same with two lowering writes during the hold
``soft_drain_span_raise``          the same with a raising write during the hold, to 150 µs
                                   (below the held span) or 320 µs (above it)
``soft_drain_span_after``          the same, then a second job whose senses are lost once the
                                   hold has ended, whose drain runs for the lowered value
``soft_abort_hard_end``            an abort while the status of the job's last hard step is held:
                                   the job completes ABORTED with no SENSE and ``SOFT`` stays 0.
                                   ``soft_abort_wait`` aborts well after that step has ended, and
                                   the job counts in ``SOFT``
``soft_senses_write``              16 jobs ask for more than 8 slots while firmware rewrites
                                   ``SOFT_CFG.senses`` (0, 1, 3, 5, 7 and random values) in
                                   bursts, which half of the ladder ends, soft readouts and
                                   completions start. Every sense delta is 0 and each count has its
                                   own LLR entry. Each job's SENSE count is a value in force from
                                   its ladder end to its first SENSE, and each slot names that
                                   count in its DATA_OUTs, takes that many packets and is read
                                   out. No packet is lost, stale or bad, and every job completes
                                   once, OK with method 4 where its soft decodes pass
``soft_refine_slverr``             SLVERR on the first read-back burst of one refinement and on
                                   two bursts of another ends each without a table write, with
                                   the job OK with method 4 and its slots free, ``COUNTER 18``
                                   counting each failing burst once, interrupt bit 10 set and no
                                   bus-error event. A later soft read shows the loaded entries,
                                   which a refinement without an error moves
``soft_invalidate``                DIE_CMD invalidate meets a two-sense soft step of codewords 0
                                   and 1 at its first SENSE, the DATA_OUT of codeword 0 at sense
                                   0, its second SENSE, or the DATA_OUT of codeword 0 at sense 1
                                   while slot 0 is read out and decoded slowly. The step repeats
                                   at the same offsets under a new step number, starting with a
                                   SET_OFFSETS, from the drain span plus 4 µs after the stop to
                                   two sweeps and 4 µs later where a DATA_OUT went out, and within
                                   two sweeps and 4 µs of the stop where none did. Each job
                                   completes OK with method 4,
                                   ``SOFT`` counts it once and ``STALE_DECODE`` stays 0. Odd seeds
                                   give the dies stripe groups, and no XOR recovery starts
``soft_error_drain``               codewords 0 and 2 fail with one sense. Slot 0 is read out and
                                   its soft decode answers 1,500 cycles later, while the
                                   DATA_OUT of codeword 0 ends by a failure status about 800
                                   cycles after it, by a 30 µs ``OP_TIMEOUT``, or by DIE_CMD
                                   invalidate. The job completes OP_ERROR or OP_TIMEOUT with
                                   method 4, or repeats and completes OK, only in the drain
                                   window of ``soft_invalidate``. A failure of the SENSE
                                   completes OP_ERROR without a drain. ``STALE_DECODE`` stays 0
``soft_read_count_lost_status``    the channel sends the sense packet of the only soft DATA_OUT
                                   and never its status (``OP_TIMEOUT`` 600 µs), and the soft
                                   decode fails. The job completes UNCORRECTABLE with method 5
                                   and the soft die step in its read count
================================== ===========================================================

XOR recovery
------------

The buffer model on ``m_axi`` is an AXI4 slave over a sparse memory that reads as
garbage until written. Each ready is low on 30% of cycles by default and responses wait a
random time. A write reaches memory only with its response, and a read takes its data
when its beats are sent, so reads are served ahead of earlier writes whose response has
not yet been sent. The model flags a burst that is not INCR with 32-byte beats, a burst
across a 4 KiB boundary, partial strobes, a wrong WLAST, a payload that changes before its
handshake, and a read of a range whose last write has no response yet. It returns SLVERR
or DECERR for bursts in a chosen address range.

Firmware loads stripe groups, and the harness writes each stripe's last die as parity, so
its data is the XOR of the other members' data. A member context's ops are checked
against the stripe of a job in recovery, and its hard decodes write the member's data
into the scratch region. When a job completes OK with method 5, every rebuilt codeword in
its buffer must equal the written data byte for byte. No job of a stripe may complete
while a member still holds its die or has a decode open.

The reference model checks the READs of member contexts as it checks a job's: the first
read with its interpolation, term and clamp, the read at the defaults after a hit, the table
steps and the valley search where it is enabled, advanced by the member's decode results.
A member's intake does not show at the ports, so the harness gives the model the span from
the end of its owner's hard ladder to the member's first op. Every register state of intake
(``ZONE0`` to ``ZONE2``, ``WL_LAST``, ``INTERP_CFG``, ``TEMP_CFG`` and ``DIE_TEMP``) and every
bank active in that span gives a candidate, with the outcomes of the lookup at the first op.
The model does not follow the cache updates of member reads, so a member whose zone's or
neighbour's set changed in the span, or whose key an earlier member read had, is left
unchecked. The soft and XOR runs report how many members and reads were checked.

=================== ===================================================================
test                checks
=================== ===================================================================
``xor_rebuild``     four stripes over buffers of garbage, one and four codewords rebuilt
``xor_slverr``      SLVERR on a write in mid-stripe ends the job BUS_ERROR, and the next
                    stripe on that engine rebuilds correctly (``xor_decerr``: DECERR on
                    a read)
``xor_engines``     six XOR jobs for two engines while ``m_cpl`` is held not ready
``xor_abort``       abort with the members' statuses held, completion only after every
                    member has ended (``xor_deadline``: the time budget)
``xor_erase``       an erase notify of the stripe's block during recovery
``xor_no_stripe``   a die without a group and a group of one end UNCORRECTABLE without
                    member reads, a failing member ends the job UNCORRECTABLE
``xor_reset``       reset during XOR writes, an APB access in the first cycle after it,
                    then a rebuild
``xor_late_member`` a member read sent after the job's deadline has passed, while a
                    stripe of sixteen dies holds the other member contexts: the job
                    completes DEADLINE with method 5 after its members, the late member
                    starts no step after the deadline sweep, and no XOR burst starts
                    after the stop
=================== ===================================================================

Health and registers
--------------------

Events are read back through ``EVENT_STATUS``, ``EVENT_LO`` and ``EVENT_HI`` and
compared with the completions and injected faults that caused them. A cache parity error
cannot be raised from the ports. The RTL builds of the top-level testbench bind a small
module into ``rrm_top`` that inverts a stored bit of either tag copy of the cache through
functions exported to the harness, without a switch or port in the RTL.

===================== =================================================================
test                  checks
===================== =================================================================
``health_depth``      refresh at the read-count threshold, host jobs only, the filter of
                      the 8 most recently flagged blocks, event fields and the counter
``health_confidence`` refresh of a hit at or below the confidence threshold that needed
                      more than its first read
``health_overflow``   70 events into the 64-entry queue, overflow flag, interrupt and
                      counter, the order of the popped events, clear on write
``health_irq``        every interrupt source but the parity error set with its enable
                      clear, then enabled and cleared one at a time
``health_parity``     a tag bit of one way of a full set inverted: the key hit before
                      and misses after it, with one parity event carrying its die,
                      block, zone and context, the interrupt and ``COUNTER 10``, then
                      misses without an event, and a new key takes the failed way
                      rather than the oldest. A bit of the update copy inverted: the
                      next update raises the event with its own key and context 511
``health_reload``     a bank commit while retries run leaves running jobs on their
                      thresholds, a reset while retries run clears queue, interrupts and
                      counters
``registers``         both builds: reset values, ``TEMP_CFG``, ``PLANE_CFG`` and every
                      ``DIE_TEMP`` word included, ``VERSION`` of the release, PSLVERR on
                      writes to ``ID``, ``BUILD`` and ``VERSION`` and on accesses to
                      0x0F4 to 0x0FC and 0x184 to 0x3FFC, partial and unaligned accesses,
                      read-back of the scalar fields, of ``INTERP_CFG.edge`` and of
                      ``TEMP_CFG`` with a negative ``T_ref``, every ``DIE_TEMP`` word read
                      in the access after its write, an interrupt cleared by W1C,
                      counters 0 to 28 zero after reset and cleared on write
``first_cycle``       both builds: every port in the first cycle after reset, ``ID`` read
                      then, and ``VERSION`` read in the first cycle after a second reset
``registers_soft``    reset value and read-back of every field of every register,
                      ``TEMP_CFG`` and every ``DIE_TEMP`` word included, read-only
                      offsets, table reads, counters 0 to 26, and ``COUNTER 26``
                      counting a first read clamped to a range that excludes zero and
                      cleared by a write, in both builds
``lean_ladder``       lean build: soft and XOR ports idle and not ready, the ladder ends
                      UNCORRECTABLE after the valley search
===================== =================================================================

Wordline interpolation at the top level
---------------------------------------

These tests check the first read of every cache hit against offsets that the test works
out itself from the interface section "Wordline interpolation", apart from the reference
model, which checks the same reads on its own. Each job reads one codeword. The test names
the offsets at which an address decodes, and every other address decodes wherever it is
read, so the test knows which step of a job passes and what each cache update carries. It
keeps its own copy of the entries it taught, with their confidence, by the update rules of
the history cache. For each job it compares the levels of the page type at its first READ,
as the die received them from the SET_OFFSETS template, and the completion's hit bit.

An entry is taught by a read at the zone's centre that misses or fails its first read and
passes at a retry step holding the wanted offsets, with interpolation disabled. Further
reads there pass at their first read and confirm it. The level map allows -64 to 63.
Unless a test says otherwise, the zone boundaries are 16, 32 and 48 with ``WL_LAST`` 63,
so the centres are 7, 23, 39 and 55 and ``t`` is the distance from the centre. The
sequencer and decoder models answer within tens of cycles. ``interp_latency`` runs at 320
cycles per microsecond, like the other latency runs, and the rest at 32. Every test runs in
both builds.

==================== ===================================================================
test                 checks
==================== ===================================================================
``interp_offsets``   reads below, at and above a zone's centre, in the outer halves of
                     zones 0 and 3 and past ``WL_LAST``, with the neighbour missing,
                     erased and not relearned, valid only for another page type or below
                     ``min_conf``, with the zone below ``min_conf``, and with entries 127
                     apart in both directions (an exact half rounds away from zero), then
                     at ``min_conf`` 1 and 0, a first step repeated at the same offsets
                     after a die-invalidate met its SET_OFFSETS or its READ, and reads
                     with interpolation disabled
``interp_zones``     entries taught in zones of 16 read under other boundaries: a zone of
                     one wordline beside a zone of 32 (``t`` = 15, 14 and 0, entries 127
                     apart), zone 0 empty, boundaries out of order with zone 1 empty, and
                     ``WL_LAST`` below ``ZONE2`` with zone 3 empty, once inside zone 2 so
                     that reads past it in zone 2 keep their neighbour below
``interp_writes``    ``ZONE0``, ``ZONE1``, ``ZONE2``, ``WL_LAST``, ``INTERP_CFG.enable``
                     and ``INTERP_CFG.min_conf`` written and written back while reads run,
                     and two of them back to back. Twelve reads on twelve dies are taken
                     on consecutive cycles from at least two cycles before to five after
                     each write's access cycle. A read taken from the fourth cycle after
                     it must see the new value and an earlier one the old value, and the
                     reads in the third and fourth cycle must differ
``interp_review``    zone 1 at 10 and zone 2 at 26: a read at ``t`` = 12 passes at 22
                     while its decode is held, zone 2 fails at 26 and recovers at 30
                     before the held job completes, and the update confirms zone 1 at 10.
                     In the mirror case zone 2 is below ``min_conf`` at the lookup and
                     confirmed before the update, and in a third it is evicted by eight
                     new keys of its set. Zone 1's confidence is read back through
                     ``min_conf`` at and one above its expected value
``interp_two_zones`` zones 1 and 2 of one block fail their interpolated first reads toward
                     each other while both are live, and each update carries its own
                     table step. Two reads toward each other then pass together and
                     confirm both entries
``interp_stale``     the page decodes at 0, zone 1 holds 20 and zone 2 holds 30. The
                     interpolated hit fails, passes at the defaults (method 1) and
                     replaces the entry with 0, which then stays while reads toward the
                     stale neighbour keep failing their first reads
``interp_reset``     reset while interpolated reads run, ``ZONE0`` to ``ZONE2``,
                     ``WL_LAST`` and ``INTERP_CFG`` read in the first cycles after it, a
                     read offered from the first cycle with interpolation enabled during
                     the sweep, taken in the first cycle ``s_req`` is ready and missing
                     at the defaults, and interpolation off after a second reset until
                     ``INTERP_CFG`` is written
``interp_latency``   request to first op of 100 interpolated hits on idle dies under
                     background misses on dies 64 to 127, each within 10 cycles
``interp_parity``    a flipped tag bit in the neighbour's way, in another way of the
                     neighbour's set, in another way of the zone's set, and in both sets
                     at once: the zone's hit and offsets, ``r`` = 0 for the neighbour's
                     set only, the events with their keys and the lookup's context, one
                     count in ``COUNTER 10`` per lookup, the interrupt, and the clean-up
                     of the zone's set before the neighbour's
==================== ===================================================================

Together they reach the ``interp_`` cover points: ``interp_lower``, ``interp_upper``,
``interp_none``, ``interp_nbr_miss``, ``interp_nbr_pt``, ``interp_nbr_conf`` and
``interp_zone_conf`` in ``interp_offsets``, ``interp_nbr_parity`` and
``interp_double_parity`` in ``interp_parity``, and ``interp_confirm`` in ``interp_review``.

Edge extrapolation and the prediction clamp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``edge_`` tests (``dv/top/top_edge_tests.cpp``) work the same way, with a bench that
works out each job's expected first read and read at the defaults from the interface
specification: the pair the read picks, ``t``, the rounding, the neighbour's
qualification, the value at full width, the clamp to the bound bank's legal ranges and the
cache update rules. The bench keeps its own count of what ``COUNTER 26`` must read, and the
reference model checks every READ as well. Every test runs in both builds, at 32 cycles per
microsecond except ``edge_latency``, which runs at 320.

======================= ================================================================
test                    checks
======================= ================================================================
``edge_offsets``        extrapolation in the lower half of zone 0 and the upper half of
                        zone 3 with every ``t`` from 1 to 15 on both sides, entry pairs
                        whose halves round both ways, an empty zone on the read's side,
                        the nearest pair of centres, reads at a centre, a neighbour
                        missing, of another page type or below ``min_conf``, and the same
                        reads with ``edge`` clear and with ``enable`` clear
``edge_clamp``          clamps at both ends on flat, interpolated and extrapolated hits,
                        extrapolation past the 7-bit range, a range narrowed by a commit,
                        a miss and a read at the defaults under ranges that exclude zero,
                        24 reads at once, a commit among reads on consecutive cycles, a
                        die-invalidate repeating a clamped first read and a clamped read
                        at the defaults, and a read at the defaults aborted in its die
                        queue. Each part checks ``COUNTER 26``, ``COUNTER 11``, the event
                        queue, the event interrupt and the completion's clamp bit, and a
                        clamped table value in the same test still raises its event, bit
                        and count
``edge_clamp_inverted`` a legal range whose minimum lies above its maximum, for a miss,
                        a hit, a read at the defaults and a table value
``edge_confirm``        a pass on a clamped, an extrapolated and an extrapolated and
                        clamped first read confirms the zone entry's own levels, seen by
                        later reads at the centre and at ``min_conf`` just below and above
                        the expected confidence, and a pass at the clamped defaults stores
                        the clamped defaults
``edge_eligible_die``   240 extrapolated, clamped hits on dies that are already eligible
                        with a background read waiting, so that the first step is picked
                        in the cycle in which its offsets are written, and every READ goes
                        out at its own job's offsets
``edge_writes``         ``INTERP_CFG`` written (``edge``, ``enable``, ``min_conf``) among
                        reads in every cycle from two before to five after the write, with
                        ``ZONE0`` and ``WL_LAST`` writes and two writes back to back
``edge_reset``          reset during extrapolated and clamped traffic, ``COUNTER 26`` and
                        ``INTERP_CFG`` read in the first cycle after it, a read offered
                        from that cycle, and ``edge`` clear again after a second reset
``edge_latency``        request to first op on 100 extrapolated hits, most of them
                        clamped, on idle dies under background misses, at most 10 cycles
======================= ================================================================

They reach the cover points of the table below that name an extrapolated or clamped read.

Temperature compensation at the top level
-----------------------------------------

The ``temp_`` tests (``dv/top/top_temp_tests.cpp``) run on the bench of the ``edge_`` tests,
which the two files share. For each request the bench takes ``T_die - T_ref`` from the
``DIE_TEMP`` and ``TEMP_CFG`` values that the request samples, by the same rule of the fourth
cycle as the boundaries, and each level's term from the coefficients of the bank the job
binds to. It adds the term to the first read of a hit or a miss and takes it as the read at
the defaults, clamps the sum, and subtracts the same term from the offsets that a recovering
step sends to the cache. A first-read pass after a hit sends the entry's own levels. The
reference model checks every READ as well. Coefficients go into both banks at bring-up and
with every later bank, because table contents are undefined after reset. Every test but
``temp_xor_members``, which needs XOR recovery, runs in both builds, at 32 cycles per
microsecond except ``temp_latency``, which runs at 320.

====================== ================================================================
test                   checks
====================== ================================================================
``temp_offsets``       flat, interpolated and extrapolated hits, misses and hits that
                       fail to the defaults on twelve dies from -15 to 75 degrees, with
                       a coefficient per level of both signs, for entries taught with
                       compensation off and on, then with ``T_ref`` at 40, with
                       compensation off, with the temperatures rotated and with other
                       coefficients
``temp_term_extremes`` 28 cases of coefficient, ``T_ref`` and die temperature with terms
                       worked out by hand: products at and beside halves of both signs,
                       +63 and -64 exact and one past, and every pairing of -128 and +127
                       for the die temperature, ``T_ref`` and the coefficient. Misses read
                       the term, and hits on entries of -60 and +50 show a saturated term
                       apart from a clamped sum
``temp_writes``        a ``DIE_TEMP`` word, ``TEMP_CFG.enable`` and ``T_ref`` written among
                       twelve reads of that word's four dies taken from two cycles before
                       to five after each access, two writes back to back, and a write of
                       another word. Then four writes while a hit of the die is held in
                       its first step, each passing at the defaults or at a table step:
                       that read and the entry read back show the lookup's term
``temp_bank_commit``   eight hits held in their first step while a bank with other
                       coefficients is committed keep the old terms for the read at the
                       defaults and the update, later hits use the new ones, and a commit
                       among twelve hits on consecutive cycles
``temp_relearn``       ``T_ref`` 85, coefficient -32 and the die at 25 (term +30): a zone
                       recovering at -40 stores -70 and its next first read passes at -40,
                       for a fresh zone and a zone that held an entry, the reverse sign
                       (``T_ref`` -35, term -30, +40 stored as +70), and the ends of the
                       8-bit range (-127 and +127 stored)
``temp_hot_clamp``     96 reads on dies 140 degrees and more above ``T_ref``, whose terms
                       saturate beyond the legal ranges, so that every miss, interpolated
                       and extrapolated first read and every read at the defaults clamps:
                       ``COUNTER 26`` counts them, while ``COUNTER 11``, the event queue,
                       the event interrupt and the clamp bits stay clear. A table value
                       out of range then still raises its event, bit and count
``temp_confirm``       a pass on a compensated, a compensated and clamped, and an
                       extrapolated, compensated and clamped first read confirms the zone
                       entry's own levels, seen at the centre as the entry plus the term
                       and through ``min_conf`` at and one above the expected confidence
``temp_mid_traffic``   an erase under held hits that would update, a flipped tag bit under
                       a compensated hit (a miss at the term with its parity event), reset
                       among compensated reads with ``TEMP_CFG`` and a ``DIE_TEMP`` word read
                       in the first cycle after it, a read offered from that cycle with
                       compensation written during the sweep, and compensation off after a
                       second reset until written
``temp_eligible_die``  the 240 rounds of ``edge_eligible_die`` with every hit compensated
                       and many clamped
``temp_latency``       request to first op on 100 flat and extrapolated hits, each with a
                       non-zero term, at most 10 cycles
``temp_invalidate``    a die-invalidate meets the SET_OFFSETS or the READ of the first
                       step of a compensated flat, interpolated and extrapolated hit, of
                       hits that fail to the defaults and to a table step, and of misses
                       that pass at their first read and at a table step: every read of
                       the repeated step is at the compensated, clamped first-read
                       offsets, the job completes once with its status, method and read
                       count, ``COUNTER 26`` counts the first read once, and later reads
                       show its one cache update, a confirm through ``min_conf``
``temp_xor_members``   build with XOR: the members of four stripes, on twelve dies from
                       -40 to 95 degrees, read as flat, interpolated and extrapolated hits,
                       hits whose neighbour is missing and misses, some clamped and some
                       failing to the defaults or the table step. Every member read
                       equals the bench's, and the reference model checks every member's
                       first read with its term
====================== ================================================================

Multi-plane reads at the top level
----------------------------------

The ``plane_`` tests (``dv/top/top_plane_tests.cpp``) drive ``s_req`` through a bench of
their own, which records the handshake cycle of every transfer and forms the packets and
groups again from the interface's rules, apart from the reference model. From the ops on
``m_op`` it then checks every group step once its members have completed: SET_OFFSETS of
members in order of arrival, a PLANE_READ for each member but the last and a READ for the
last, none of them before the close, then a DATA_OUT per member in the same order, with no
op of another context in between. A member that completed ABORTED or DEADLINE with no op has
left before the pick. Every op of a read carries its request's plane, and a read taken
singly never sends a PLANE_READ. The bench counts ``COUNTER 27`` from the group steps that
reached their READ with two or more members and ``COUNTER 28`` from its own grouping, and
both must match exactly at the end of each test. Tests that force faults or invalidate a
die accept a group step that ends early.

Each test states its scenario to the bench, such as the group that a packet must form or a
read that must be taken singly and counted, and fails when the traffic did not build it.
The tests run at 32 cycles per microsecond, except the latency runs and
``plane_member_bound``, which run at 320. Every test runs in both builds, except
``plane_soft_member`` and ``plane_xor_member``, which need soft read and XOR recovery.

======================== ================================================================
test                     checks
======================== ================================================================
``plane_groups``         groups of two, three and four on idle dies, host and background,
                         in random plane order, some with blocks that need table steps; a
                         member exactly ``gap`` cycles after the last transfer joins and one
                         a cycle later starts a new packet; a fifth read and a sixth behind
                         a group closed by its fourth member; groups of one closed by the
                         gap and by a read of another die that carries ``s_req_tlast``; a
                         gap of 0 acting as 1, and a gap of 255 across a pause of 200 cycles
``plane_singles``        a read of another die, wordline, page type or host bit and a read
                         of a plane already in the group, each between two members; a
                         duplicate tag, an abort of a free tag and a reserved kind inside a
                         packet; a dropped first transfer; a first accepted read with
                         ``s_req_tlast`` that is not counted; an abort of a member and a read
                         of its tag inside the same packet
``plane_commit``         a commit after the first, second and third read of a packet: reads
                         bound to the new bank are taken singly and counted, and a whole
                         packet after the commit forms a group on the new bank
``plane_config``         ``PLANE_CFG`` after reset, all ones written and read back as
                         0x0000FF01; in die-wide mode three packets of four run singly
                         with no PLANE_READ and no count; writes refused while a read waits
                         for its decodes, while a RESTORE is outstanding with no context
                         live, in the access cycle of a read (which runs die-wide) and while
                         an open group has lost its only member; a write taken on an idle
                         block, with the read in the next cycle opening a group
``plane_open_leave``     on a held die, the first member of an open packet passes its
                         deadline (first round) or is aborted (second round) while reads of
                         another die and aborts of a free tag keep the packet open; the
                         member completes before the die is released, the rest of the packet
                         joins the group, a second packet forms a group, and four more
                         groups wait on other held dies at once; a first member that left
                         still counts toward four, so after three more joins a read of
                         its plane is taken singly
``plane_abort_reuse``    a group of two waits on a held die with a single read behind it;
                         its first member is aborted and its tag is sent on another die in
                         the cycle after the completion, as a single read and as the first
                         member of a new group; nothing of the held die moves until it is
                         released, and then the remaining member reads as a single read
``plane_invalidate``     a die-invalidate while the group step's first SET_OFFSETS, a
                         PLANE_READ, the READ, the first, third and last DATA_OUT are
                         outstanding, and after the last DATA_OUT status; members whose
                         DATA_OUT had not gone out repeat as single reads with SET_OFFSETS
                         first, and a member whose DATA_OUT was outstanding, with decodes
                         that never report, repeats only after its decode deadline; an
                         invalidate while an open group holds its die with no op
                         outstanding, after which every member reads singly
``plane_member_bound``   ops that each take close to ``OP_TIMEOUT`` and members 200 cycles
                         apart with a gap of 255; a member whose 3 µs budget ends just
                         after the pick, then four such members, complete DEADLINE within
                         the group member's bound and past a single read's
``plane_slots``          128 groups of one waiting on eight held dies; packets on held and
                         idle dies then find no slot and all their reads are counted; 16
                         members aborted free their slots at once and the next packet groups;
                         after the release, packets of four group again
``plane_restore``        ``DIE_CMD`` restore after reset restores planes 0 to 3 in order,
                         then nothing while every level is known zero, then only the plane
                         that a table step left non-zero; auto-restore after a group whose
                         members pass at table steps restores exactly their planes; in
                         die-wide mode one RESTORE names plane 0
``plane_two_groups``     a host group, a background group, a host single read and a second
                         host group behind a held die run host first in queue order, and a
                         packet on a die whose group step runs waits for it
``plane_group_faults``   an op error at a SET_OFFSETS, a PLANE_READ, the READ and the first
                         and third DATA_OUT, timeouts at a PLANE_READ and the last DATA_OUT
                         and a corrupt status of the READ; members whose DATA_OUT status had
                         not returned complete with the error, the others OK, and a later
                         group on the die sets every member's offsets again
``plane_reset``          reset with two reads of a packet taken, a group waiting and one in
                         its step; ``PLANE_CFG`` and counters 27 and 28 read in the first
                         cycle after reset; firmware and ``PLANE_CFG`` written during the
                         sweep; a packet offered from the first cycle groups its own reads
``plane_soft_member``    a member of a group of three whose hard decodes fail passes in the
                         soft read, on its own plane and with no further PLANE_READ, as the
                         middle and as the last member
``plane_xor_member``     a member whose hard and soft decodes fail is rebuilt by XOR while a
                         packet on a die of its stripe is held open, and the member reads
                         taken in meanwhile never join that packet's group
``plane_random``         random packets of one to five reads with reads that do not fit,
                         duplicate tags, aborts of live tags, bad requests, short budgets,
                         pauses around the gap and packets ended by the gap, with
                         backpressure on ``m_op`` and ``m_cpl``
``plane_random_faults``  the same with four times the plan's fault rates: stalls, timeouts,
                         corrupt and late statuses, op errors and late decodes
``plane_latency``        packet latency, see Latency
``plane_throughput``     one request per cycle with packets, see Throughput
======================== ================================================================

The measurement runs ``warm_cache_planes``, ``warm_cache_planes_short`` and
``warm_cache_planes_wide`` use the same bench and are described under Warm cache on
multi-plane reads.

Together the tests reach the cover points of multi-plane reads in the table below:

* ``plane_groups``: ``group_of_two``, ``group_of_three``, ``group_of_four``,
  ``group_left_with_one``, ``plane_closed_with_two``, ``plane_closed_with_three``,
  ``plane_closed_with_four``, ``plane_close_last``, ``plane_close_fourth``,
  ``plane_close_gap``, ``plane_single_closed``, ``plane_set_offsets_open`` and
  ``plane_cfg_accepted``;
* ``plane_singles``: ``plane_single_die``, ``plane_single_wordline``,
  ``plane_single_page_type``, ``plane_single_host``, ``plane_single_plane`` and
  ``plane_member_abort_held``;
* ``plane_commit``: ``plane_single_bank``;
* ``plane_slots``: ``plane_slots_full``, ``plane_single_no_slot``,
  ``plane_single_no_slot_later`` and ``plane_open_on_returned_slot``;
* ``plane_open_leave``: ``member_removed_from_open_group``;
* ``plane_invalidate``: ``taint_before_data_outs``, ``taint_between_data_outs``,
  ``taint_at_last_data_out``, ``taint_with_no_op_outstanding`` and
  ``member_reaches_ended_group``;
* ``plane_group_faults``: ``op_error_in_group_step`` and ``op_timeout_in_group_step``;
* ``plane_restore``: ``restore_plane_command``, ``restore_plane_auto`` and
  ``restore_command_none_needed``;
* ``plane_config``: ``plane_cfg_refused``, ``plane_cfg_refused_sched``,
  ``plane_cfg_refused_read``, ``plane_packet_ignored`` and
  ``open_group_emptied_then_closed``;
* ``plane_xor_member``: ``plane_xor_in_packet``;
* ``plane_reset``: ``plane_reset_in_packet``;
* ``plane_throughput``: ``plane_all_dies_busy``.

Cover points
------------

======================================== ==============================================================
name                                     meaning
======================================== ==============================================================
``hit_first_read_pass``                  a history hit passes at its cached offsets
``hit_worse_than_default``               a hit fails at cached offsets and passes at the defaults
``miss_default_pass``                    a miss passes at the defaults and allocates nothing
``table_step_pass[1:8]``                 a codeword first passes at table step n
``valley_pass``                          a codeword first passes at the valley estimate
``valley_estimate_repeat``               a codeword still fails at the estimate, which is read once more
``valley_repeat_pass``                   the last failing codeword passes at the repeat of the estimate
``valley_fit_at_minimum``                a fitted estimate equal to the running minimum is proposed for a read
``valley_fallback``                      a concave or degenerate fit falls back to the running minimum
``valley_extension``                     the search adds an extension probe
``pass_mid_search``                      a codeword passes during the valley search and goes syndrome-only
``valley_after_table_pass``              every codeword has passed at a table step, and the search starts
``valley_after_defaults_pass``           every codeword has passed at the defaults, and the search starts
``valley_last_pass_mid_search``          the last failing codeword passes during the search, which goes on
``valley_passed_estimate_update``        a search after a pass completes with the estimate's update
``valley_passed_fault``                  a fault ends a search after a pass: OK with no update
``valley_passed_deadline``               the deadline ends a search after a pass: OK with no update
``valley_passed_none``                   a NONE ends a search after a pass: OK with no update
``steer_first_jump``                     a saturated search makes its first steering move
``steer_secant``                         a steering move from the secant of the last two points
``steer_guard_jump``                     a steering move of the largest jump, with nothing divided
``steer_bracket``                        a steering candidate outside the bracket is replaced by its midpoint
``steer_end_below``                      steering ends at a read under the saturation threshold
``steer_end_balanced``                   steering ends at a read with a disparity of zero
``steer_end_reads``                      steering ends when its reads are used up
``steer_end_bracket``                    steering ends with the bracket ends 1/16 apart
``steer_end_no_change``                  steering ends at a move that changes no level
``steer_end_no_metric``                  steering ends at a read without a metric
``steer_timeout``                        a decode of a steering read times out
``valley_start_last``                    a saturated ladder starts its search at its last table step
``valley_start_restart``                 the same, where an earlier step held the lowest metric
``valley_start_last_steer``              the same, and steering runs
``soft_pass``                            a codeword passes in soft decoding
``soft_refinement``                      a trusted soft pass refines the LLR table
``soft_wait``                            a job waits for soft slots
``soft_refine_estimate_stop``            a release or timeout frees the slots in the estimate stage before the table write
``xor_pass``                             a codeword is recovered by XOR
``xor_wait``                             a job waits for a stripe engine
``uncorrectable``                        a job ends uncorrectable
``erased_page``                          an all-ones page is classified as erased
``interrupted_page``                     an all-zeros page is classified as program-interrupted
``untrusted_pass``                       a pass above the trust threshold is treated as a failure
``table_clamp``                          an illegal table value is clamped and flagged
``erase_during_retry``                   an erase of the block arrives while its retry is in flight
``stale_update_dropped``                 a cache update of an old block generation is dropped
``parity_miss``                          a cache parity error counts as a miss
``lru_eviction``                         an update evicts the oldest valid way
``four_page_types_one_zone``             four page types of one zone recover at the same time
``interp_lower``                         a first read interpolates toward the zone below
``interp_upper``                         a first read interpolates toward the zone above
``interp_none``                          a hit has no neighbour (centre, edge half, empty zone or disabled)
``interp_nbr_miss``                      a neighbour exists but its key is not in its set
``interp_nbr_pt``                        the neighbour's entry is not valid for the job's page type
``interp_nbr_conf``                      the neighbour's confidence is below ``INTERP_CFG.min_conf``
``interp_zone_conf``                     the zone entry's confidence is below ``INTERP_CFG.min_conf``
``interp_nbr_parity``                    a parity error in the neighbour's set sets the correction to zero
``interp_double_parity``                 one lookup finds parity errors in both sets
``interp_confirm``                       a first-read pass with a correction other than zero confirms the entry
``extrap_zone0_lower``                   a read in the lower half of zone 0 extrapolates from zone 1
``extrap_zone3_upper``                   a read in the upper half of zone 3 extrapolates from zone 2
``extrap_inner_from_above``              a read in zone 1 or 2 extrapolates from the zone above beside an empty zone below
``extrap_inner_from_below``              a read in zone 1 or 2 extrapolates from the zone below beside an empty zone above
``extrap_weight_full``                   an extrapolated lookup has the weight 15
``extrap_first``                         a qualified first read extrapolates with a weight other than zero
``extrap_wide``                          an extrapolated level lies outside -64 to 63 before the clamp
``clamp_min``                            a first-read level is raised to its legal minimum
``clamp_max``                            a first-read level is lowered to its legal maximum
``clamp_both_ends``                      one first read is clamped at both ends
``clamp_interp``                         an interpolated first read has a clamped level
``clamp_extrap``                         an extrapolated first read has a clamped level
``clamp_flat_hit``                       a hit with no correction has a clamped level
``clamp_miss``                           the first read of a miss, its temperature term, is clamped
``defaults_clamped``                     a read at the defaults is dispatched with a clamped level
``defaults_clamped_pass``                a job passes at clamped defaults and stores them
``defaults_clamped_table_clamp``         a job with clamped defaults ends with the clamp bit of a later table step
``pred_clamp_add_two``                   ``COUNTER 26`` counts both kinds of prediction clamp in one cycle
``pred_clamp_clear_kept``                a prediction clamp in the cycle of a write that clears ``COUNTER 26`` is kept
``first_read_forwarded``                 a first step picked in the cycle of its offsets' write takes them from the forward register
``first_read_from_array``                a first step takes its offsets from the scheduler's first-read array
``op_timeout``                           an op times out and the die's offsets become unknown
``op_timeout_in_soft``                   an op times out in the middle of a soft read
``soft_failure_drain``                   a soft die step that failed after a DATA_OUT drains before its job completes
``soft_taint_drain``                     a soft die step tainted after a DATA_OUT drains before it is repeated
``soft_step_repeated``                   a soft step is repeated after a die-invalidate
``c_error_beats_in_one_burst``           a refinement read-back burst carries an error on a second beat
``c_error_bursts_back_to_back``          a failing refinement burst is counted as the next one ends failed
``corrupt_status``                       a status with a bad check byte is dropped
``late_status``                          a status after its op's timeout is dropped
``late_decode``                          a decode result for an old step is dropped
``stale_sense``                          a sense packet for a released slot is dropped
``abort_queued``                         an abort removes a job from a die queue
``abort_holding_die``                    an abort arrives while the job holds its die
``deadline``                             a job's deadline expires
``background_aged``                      a background job is granted by the aging bound
``first_step_before_lower_die``          a first step is picked while a later one of a lower die waits
``first_steps_past_window``              a first step past seven cycles is picked while another waits
``first_hit_before_older_miss``          the first step of a hit is picked while an older one of a miss waits
``restore``                              a RESTORE is issued
``table_commit_in_retry``                a table bank is committed while retries run
``shadow_write_refused``                 a write to a shadow bank with bound jobs is refused
``reset_in_retry``                       a reset arrives while retries run
``live_tag_reuse``                       a request reuses a live tag and is dropped
``all_dies_busy``                        a request is accepted while all 128 dies are busy
``completion_backpressure``              ``m_cpl`` holds not ready while jobs complete
``refresh_flag``                         a block is flagged for refresh
``event_queue_overflow``                 the health event queue overflows
``temp_die_first_new``                   a request in the first cycle that sees a new ``DIE_TEMP`` value for its die
``temp_die_last_old``                    a request in the last cycle that sees the old ``DIE_TEMP`` value
``temp_cfg_first_new``                   a request in the first cycle that sees a new committed ``TEMP_CFG``
``temp_disabled_masked``                 compensation disabled with the die away from ``T_ref``, so the difference is 0
``temp_delta_max``                       a lookup with a temperature difference of +255
``temp_delta_min``                       a lookup with a temperature difference of -255
``temp_member_sampled``                  an XOR member read samples a non-zero temperature difference
``upd_offset_min``                       a cache update at the job unit's port carries a level of -128
``upd_offset_max``                       a cache update at the job unit's port carries a level of +127
``temp_sat_high``                        a lookup with a term saturated at +63
``temp_sat_low``                         a lookup with a term saturated at -64
``temp_half_positive``                   a coefficient product that is an exact positive half
``temp_half_negative``                   a coefficient product that is an exact negative half
``temp_bank1_term``                      a lookup of bank 1 with a non-zero difference and coefficients
``first_sum_wide``                       a hit whose first read sums outside -128 to +127 before the clamp
``clamp_term_only``                      a first read of a hit clamped only because of its term
``update_wide_value``                    an update writes a level outside -64 to +63 into the cache
``temp_defaults_term``                   a read at the defaults at a non-zero term, no level clamped
``temp_defaults_term_clamped``           a read at the defaults at a non-zero term with a level clamped
``temp_update_term``                     an update other than a confirm from a job with a non-zero term
``temp_update_wide``                     such an update with a level outside -64 to +63
``temp_update_extreme``                  such an update with a level at -127 or +127
``temp_confirm_wide``                    a confirm carrying a zone level outside -64 to +63
``die_temp_read_forward_stage0``         a ``DIE_TEMP`` read takes its word from the newest pending write
``die_temp_read_forward_stage1``         the same from the second pending stage, with no newer match
``die_temp_read_forward_stage2``         the same from the third pending stage, with no newer match
``die_temp_two_words_in_flight``         two pending ``DIE_TEMP`` writes to different words
``die_temp_one_word_twice_in_flight``    two pending ``DIE_TEMP`` writes to one word
``die_temp_write_past_die_count``        a write to a word that holds a die at or above ``DIE_COUNT``
``temp_coefficient_refused``             a coefficient write refused while the shadow bank is busy
``group_of_two``                         a READ ends a multi-plane operation of two members
``group_of_three``                       the same with three members
``group_of_four``                        the same with four members
``group_left_with_one``                  a group left with one member issues a READ with no PLANE_READ
``plane_closed_with_two``                a group closes with two members
``plane_closed_with_three``              a group closes with three members
``plane_closed_with_four``               a group closes with four members
``plane_close_last``                     a group closes at the ``s_req_tlast`` of its packet
``plane_close_fourth``                   a group closes when its fourth member joins
``plane_close_gap``                      a group closes when ``PLANE_CFG.gap`` cycles pass without a transfer
``plane_single_die``                     a read of a packet is taken singly for another die
``plane_single_wordline``                the same for another wordline
``plane_single_page_type``               the same for another page type
``plane_single_host``                    the same for another host bit
``plane_single_bank``                    the same for another bound table bank
``plane_single_plane``                   the same for a plane that a member of the group has
``plane_single_closed``                  the same because the group has closed at its fourth member
``plane_single_no_slot``                 a packet's first read finds no free group slot
``plane_single_no_slot_later``           a later read of that packet is taken singly
``plane_slots_full``                     all 128 group slots are held
``plane_open_on_returned_slot``          a group opens on a slot that an earlier group returned
``plane_set_offsets_open``               a SET_OFFSETS of a group step goes out while its group is open
``member_removed_from_open_group``       a member leaves its group before the pick while the group is open
``open_group_emptied_then_closed``       an open group whose members have all left closes and frees its slot
``plane_member_abort_held``              an abort of a member arrives after its group holds the die
``member_reaches_ended_group``           a member's first step reaches a group whose step has ended and reads singly
``taint_before_data_outs``               a die-invalidate taints a group step before its first DATA_OUT
``taint_between_data_outs``              a die-invalidate taints a group step between two DATA_OUTs
``taint_at_last_data_out``               a die-invalidate taints a group step with its last DATA_OUT outstanding
``taint_with_no_op_outstanding``         a die-invalidate meets a group that holds its die with no op outstanding
``op_error_in_group_step``               an op error ends a group step
``op_timeout_in_group_step``             an op timeout ends a group step
``restore_plane_command``                a ``DIE_CMD`` restore is issued as one RESTORE per plane
``restore_plane_auto``                   an auto-restore of one plane is issued
``restore_command_none_needed``          a ``DIE_CMD`` restore finds every level known zero and sends no op
``plane_cfg_refused``                    a ``PLANE_CFG`` write is refused while a context is live
``plane_cfg_refused_sched``              the same while only the scheduler is busy
``plane_cfg_refused_read``               a ``PLANE_CFG`` write is refused for a read in its access cycle
``plane_cfg_accepted``                   a ``PLANE_CFG`` write that changes a field is taken
``plane_packet_ignored``                 a transfer without ``s_req_tlast`` is taken while ``independent`` is clear
``plane_xor_in_packet``                  an XOR member read is taken in while a packet is open
``plane_reset_in_packet``                a reset arrives while a packet is open
``plane_packet_after_reset``             a group opens in the first cycle after reset
``plane_all_dies_busy``                  a packet's read is accepted while all 128 dies are busy
======================================== ==============================================================

Each cover point is a ``cover property`` of the same name in a bound checker
(``dv/checkers/rrm_*_cover.sv``, ``rrm_valley_checker.sv`` for the steering points and ``rrm_jobs_checker.sv`` for the extrapolating choice),
and ``table_step_pass[1:8]`` is eight of them,
``table_step_pass_1`` to ``table_step_pass_8``. Most are taken at ``m_cpl``, at the event
counter strobes or at the unit's own decision. Two are approximations: a job is taken to
be in retry (``erase_during_retry``, ``reset_in_retry``) once a second READ of its context
has been sent, and ``four_page_types_one_zone`` needs four jobs of one die, block and zone,
one per page type, that all completed OK past their first read and were live together.

One point is counted by the reference model instead, because no unit sees both the decode
results and which valley step is a steering read. A codeword that passes at a steering read
(``steer_pass``) is counted in the model's valley tally, and the top-level test
``valley_steering`` fails unless it counts at least two such passes, one of them the job's
last failing codeword. ``valley_pass_in_search`` fails unless two jobs pass their last
failing codeword at a steering read and then read their estimate.

Coverage
--------

``make coverage`` builds every unit test and both top-level suites with Verilator's own
line, branch and user coverage, runs them, merges the data with ``verilator_coverage``
and reports the figures of ``rtl/`` per unit and for the design. The test lists are the
ones that ``make test`` runs, read from the same make fragments, so a new test is measured
without further change. Top-level tests marked ``known:`` run and give their data, and any
other failure fails the target.

We count points as Verilator places them:

* A line point is a block of procedural code (the body of an ``always`` block, an arm of an
  ``if`` or a ``case`` item) and lists the source lines it holds.
* A branch point is one arm of an ``if`` (an ``if`` without ``else`` has an ``else`` point
  too) or one arm of a ``?:``, in procedural code and in continuous assignments alike.
* A continuous assignment has no line point of its own. A ``case`` item is a line point
  only, and a ``case`` without ``default`` has no point for the missing default.
* Points of every instance and of both builds are added up by source position.
* Counts start when a model's first reset ends. Every counter is zeroed as ``rst_n``
  rises after a clock edge in reset, so nothing reached from the random state before
  reset is counted, and a reset arm counts only from a second reset of the same model. A
  run whose models were not all zeroed this way fails.
* A point whose counter Verilator increments only in the model's initial evaluation (a
  combinational block that it splits, a guard that it folds away) counts once at time zero
  whatever the stimulus. A point that no build counts after time zero is left out of the
  figures and listed on its own in the report.

A line counts as covered when every point that lists it was reached. Code that no build
elaborates (a generate branch that neither build takes) carries no point and is not
counted. The target fails when lines or branches of the design are below 90%, when a data
file or report section is missing, when a line of the data cannot be parsed, or when a
``cover property`` in ``dv/checkers``, or a cover point of the table above, was not hit.

Points that no run after reset can reach are listed, each with its reason, in
``dv/coverage/exclusions.tsv``. An exclusion names the file, the point kind (such as
``else`` or ``cond_else``) and the source text of the point's line, which must match
exactly one line of the file. It fails when that line changes or goes, and when its point
is reached.
