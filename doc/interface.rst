Cuamba-FEC interface specification
==================================

Cuamba-FEC is the receive FEC of one four-core fiber. It demaps the equalized
samples of four cores into 3-bit soft bits, finds each core's frames, removes
the skew between cores, interleaves the soft bits into braid blocks and decodes
them with one soft-aided sliding-window decoder. Payload leaves on an
AXI4-Stream. There is one clock, and the APB4 port is in its domain.

This note fixes everything that can be seen at the ports and registers. It is
written so that a reference model and the tests can be built from it without
the RTL. Where it and the RTL disagree, the RTL is changed.

Sizes
-----

Every size follows from the block side N, set by the define ``CFEC_N`` in the
file list of each build.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
     - Full (``rtl/cfec_full.f``)
     - Reduced (``rtl/cfec_reduced.f``)
   * - Block side
     - N
     - 128
     - 32
   * - Field
     - GF(2^m), 2N = 2^m
     - m = 8
     - m = 6
   * - Component code
     - extended BCH(2N, 2N-2m-1), t = 2
     - (256, 239)
     - (64, 51)
   * - Parity bits per row
     - 2m+1
     - 17
     - 13
   * - Payload bits per row
     - N-2m-1
     - 111
     - 19
   * - Coded bits per core per clock
     - N²/64
     - 256
     - 16
   * - Complex samples per core per clock (lanes)
     - N²/128
     - 128
     - 8
   * - Rows per row write
     - N/16
     - 8
     - 2
   * - Engine lanes per bank, engines
     - N/8, 5N/8
     - 16, 80
     - 4, 20
   * - Stream data width
     - N²/16
     - 1,024
     - 64
   * - Overhead clocks per frame
     - 256/(N²/64)
     - 1
     - 16

The proof build (N = 8) contains the window memory and the syndrome store only
and has no ports of its own beyond those of its proof harness. It takes one
row per write, so a block is 8 writes, and its harness keeps every interval at
least 16 clocks long as the full and reduced builds do by construction.

Top-level ports
---------------

All ports are synchronous to ``clk``. Inputs are sampled at the rising edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - datapath reset, synchronous, active low
   * - ``presetn``
     - in
     - 1
     - register, APB and stream-output reset, synchronous, active low
   * - ``in_valid``
     - in
     - 1
     - qualifies the samples of all four cores in this clock
   * - ``in_i[c]``, ``in_q[c]``
     - in
     - 4 × LANES × 8
     - samples of core c, lane l at bits [8l+7:8l], two's complement
   * - ``enh_strobe``
     - in
     - 1
     - marks the first valid clock of a sample group of up to 16 valid clocks
   * - ``enh_factor[t]``
     - in
     - 8 × 8
     - noise-enhancement factor of tributary t, valid with ``enh_strobe``, sets
       the thresholds of the next group
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata``
     - out
     - N²/16
     - payload
   * - ``m_axis_tkeep``
     - out
     - N²/128
     - byte enables
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``m_axis_tuser``
     - out
     - 2
     - bit 0 flagged, bit 1 truncated
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 requester side
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 completer side
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled interrupt is pending

The sample ports are flat vectors. Core c occupies bits
[c·LANES·8 + 8l + 7 : c·LANES·8 + 8l] for lane l. Lanes 0 to LANES/2-1 are
polarization X and lanes LANES/2 to LANES-1 are polarization Y, oldest symbol
first. Tributary t = 2c + p is polarization p (0 for X, 1 for Y) of core c.
``enh_factor`` holds tributary t at bits [8t+7:8t].

Samples and modulation
----------------------

The equalizer output is scaled so that the QPSK points sit at ±64 in each of I
and Q, and the 16QAM levels at ±32 and ±96. In QPSK every lane of a clock holds
a symbol. In 16QAM lanes 0 to LANES/4-1 of X and LANES/2 to LANES/2+LANES/4-1 of
Y hold symbols, and the other lanes are ignored.

A DP symbol is the pair of samples at X lane i and Y lane LANES/2+i. It carries
4 bits in QPSK and 8 bits in 16QAM. The Gray map per real dimension is:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Level
     - Bits (b0 b1)
   * - QPSK
     - +64, -64
     - 0, 1
   * - 16QAM
     - -96, -32, +32, +96
     - 11, 10, 00, 01

Bit b0 is the sign bit. Bit b1 is 1 on the outer levels.

Each clock a core delivers a clock word of N²/64 coded bits. Bits 0 to
N²/128-1 are tributary X and the rest tributary Y. Within a tributary, QPSK lane
i gives bit 2i (I) and bit 2i+1 (Q). In 16QAM lane i gives bit 4i (I b0), 4i+1
(I b1), 4i+2 (Q b0) and 4i+3 (Q b1).

Soft bits
---------

A soft bit is 3 bits, ``{hard, magnitude[1:0]}``. ``hard`` is the bit decided
from the sign of the LLR (1 when the LLR favours a one). ``magnitude`` counts
how many of three thresholds the LLR magnitude reaches. An erased bit is
``{0, 0}`` and carries an erasure mark.

A clock word of a core is silent when every I and Q value of the core's symbol
lanes, in both polarizations, has \|y\| < SILENT_EDGE = 8. A silent word is
erased with the erasure mark, whatever the quantizer set holds. Zero samples
demap to hard zeros, and an all-zero braid is a codeword, so without this rule
the blocks of a fiber whose cores all collapse inside a frame would retire with
zero syndromes and leave unflagged up to the next alignment word.
Traffic at any usable noise level never gives a silent word.

The max-log LLR of a bit with sample y, per real dimension and noise variance
σ², is taken as:

- QPSK: L = 128·y/σ².
- 16QAM b0: L = 64·y/σ² for \|y\| ≤ 64, and L = 128·(y - 32·sign(y))/σ² beyond.
- 16QAM b1: L = 64·(64 - \|y\|)/σ².

The LLR thresholds are 4, 8 and 16. They are turned into amplitude thresholds
once per group, so the combiner only compares. The top threshold sets the
reliability mark, and it is high so that a wrong bit is almost never marked
(at the decoder's threshold about one marked error in 10^8 bits), because a
marked error can never be corrected. With σ²ₑ the effective variance
in force (see Channel-quality tracker), every threshold is a 16-bit integer
computed by truncating shifts:

.. list-table::
   :header-rows: 1

   * - Threshold
     - QPSK and 16QAM b1 reference
     - 16QAM sign bit
   * - u1
     - QPSK: σ²ₑ >> 5, 16QAM: σ²ₑ >> 4
     - v1 = u1 if u1 ≤ 64, else (u1 >> 1) + 32
   * - u2
     - QPSK: σ²ₑ >> 4, 16QAM: σ²ₑ >> 3
     - v2 likewise from u2
   * - u3
     - QPSK: σ²ₑ >> 3, 16QAM: σ²ₑ >> 2
     - v3 likewise from u3

With a = \|y\| (a = 128 for y = -128):

- QPSK bit: hard = (y < 0), magnitude = [a ≥ u1] + [a ≥ u2] + [a ≥ u3].
- 16QAM b0: hard = (y < 0), magnitude = [a ≥ v1] + [a ≥ v2] + [a ≥ v3].
- 16QAM b1: hard = (a ≥ 64), magnitude counts \|a - 64\| ≥ uk for k = 1, 2, 3.

A bit is reliable when its magnitude is at least ``REL_THR`` and ``REL_THR`` is
not zero. An erased bit is never reliable.

Channel-quality tracker
-----------------------

Samples are taken in groups of 16 valid clocks. A group starts at a valid clock
with ``enh_strobe`` high, and the factor F_g of each tributary in that clock
belongs to group g. A group ends after 16 valid clocks or at the next strobe,
whichever comes first, so its length L_g is 1 to 16 valid clocks. Valid clocks
outside a group are not counted. Group numbers count from the first strobe
after ``rst_n`` rises. The modulation of a sample is the active one in the
clock it enters.

The factor is unsigned with 6 fraction bits (64 is 1.0). Values below 16 are
taken as 16. Its reciprocal is R = round(16384 / F), computed by table.

Per tributary and clock the tracker takes lanes 0 and LANES/8 of that
polarization (X lane 0 and LANES/8, Y lane LANES/2 and LANES/2+LANES/8), I and
Q, so four sample values. For each value y it forms the decision error
e = y - level and adds e² to a 20-bit sum. The level is +64 for y ≥ 0 and -64
otherwise in QPSK. In 16QAM it is -96 below -64, -32 from -64 to -1, +32 from 0
to 63 and +96 from 64 up.
At the end of group g:

- V_g = sum >> 6 (the block mean);
- W_g = (V_g · R_g) >> 8, saturated to 16 bits, with R_g from F_g;
- E ← E + (((W_g << 8) - E) >>> ``EWMA_SHIFT``), with E a signed 32-bit value
  holding 8 fraction bits and ``>>>`` an arithmetic shift. E is 65,536 (256.0)
  after ``rst_n``.

We write E_g for the value of E after group g, and E_(-1) = 65,536.

Quantizer set
~~~~~~~~~~~~~

The thresholds of a core's two tributaries and its erasure state form the
core's quantizer set. The set changes only in the valid clock of a strobe, and
the new set governs the samples of that clock and of every later valid clock
up to the next change. Valid clocks outside a group keep the set in force.
The set holds the thresholds of both modulations, formed from one σ²ₑ, and
each sample is quantized with those of the modulation it entered with, so an
apply inside a group changes the thresholds from its first sample on.

At the strobe that starts group g, for g ≥ 1 and L_(g-1) ≥ 8, the set becomes:

- thresholds from σ²ₑ = (E_(g-2) · F_(g-1)) >> 14, saturated to 16 bits;
- erasure of every core that was faulted at the end of group g-2, or at the
  end of an earlier group whose fault state no change has taken yet. A change
  at the strobe of group g takes the fault states of every group up to g-2, so
  there is no erasure at g = 1.

The factor strobed with a group therefore sets the thresholds of the next
group, and E lags by two groups. When L_(g-1) < 8 the set does not change at the
strobe of group g, and F_(g-1) never sets thresholds (it still gives R_(g-1)).
This is because the tracker needs 8 valid clocks after the end of group g-2 to
form the new set. The fault state after group g-2 is then taken by the next
change, so a core that is faulted for a single group is still erased.
From ``rst_n`` until the first change, the set is the reset set: σ²ₑ = 256
(E = 65,536 and a factor of 64) and no erasure. Group 0 and the samples before
it always use the reset set.

For example, with groups of 16 valid clocks, group 5 uses F_4 and E_3 and the
fault state after group 3. When group 4 has only 5 valid clocks, group 5 keeps
the set of group 4 (from F_3 and E_2), and group 6 uses F_5 and E_4 if group 5
has at least 8 valid clocks. Group 6 then erases every core that was faulted
after group 3 or after group 4.

Core faults and BER
~~~~~~~~~~~~~~~~~~~

A core is bad in group g when V_g of either of its tributaries exceeds
``FAULT_LEVEL``. A collapsed core gives V_g = 4,096 in QPSK and 1,024 in
16QAM, so software sets ``FAULT_LEVEL`` with the modulation (the reset value
suits QPSK). A count of zero in ``FAULT_ENTER``, ``FAULT_EXIT``, ``LOCK_CNT``,
``UNLOCK_CNT`` or ``ID_PERSIST`` acts as one. After ``FAULT_ENTER`` consecutive
bad groups it is faulted, and after ``FAULT_EXIT`` consecutive good groups it
recovers. The fault state reaches the samples through the quantizer set. A
faulted core emits erased soft bits with the erasure mark.

For the pre-FEC BER estimate, each tributary counts the sample values of its
subset with \|y\| < ``BER_EDGE`` over the valid clocks of a group, and
``BER_SAMPLES`` counts the subset values of one tributary in the same clocks.
A group's values are added to ``BER_MARGIN`` and ``BER_SAMPLES`` when the group
ends, so a group that ``rst_n`` cuts is never counted, and a group open at
``presetn`` is counted whole in the new period.
The tracker runs on every core whatever ``CORE_EN`` says, and
``STATUS.CORE_FAULT`` and the ``CORE_FAULT`` interrupt are masked by the
active ``CORE_EN``. Enabling a core that is already faulted raises no
``CORE_FAULT``, and ``STATUS.CORE_FAULT`` shows it. The mask is the active
``CORE_EN`` of the clock in which the tracker reports the fault, so an apply
that loads in clock L masks from clock L+1. A fault that enters in the load
clock of an apply that stops the core still raises ``CORE_FAULT``, and one that
enters in the load clock of an apply that enables the core does not. A core that is enabled
again stays erased until its fault state recovers. With n such values among T, software estimates
BER ≈ (n/T)·σ²/(2·``BER_EDGE``·A) for QPSK (A = 64), which follows from the
Gaussian tail. ``NOISE_VAR[t]`` reports E >> 8.

Component code
--------------

The field is GF(2^m) with primitive polynomial x^8+x^4+x^3+x^2+1 (m = 8),
x^6+x+1 (m = 6) or x^4+x+1 (m = 4), and α is a root of it. A codeword has 2N
positions, p = 0 to 2N-1. Position p < 2N-1 stands for the field element
α^(2N-2-p), so p = 0 is the highest power. Position 2N-1 is the overall parity
bit, which makes the weight of every codeword even.

The code is the binary BCH code with generator g(x) = m1(x)·m3(x), of degree 2m,
where mk is the minimal polynomial of α^k. The encoder is systematic. The
information bits are positions 0 to 2N-2m-2, as coefficients of x^(2N-2) down
to x^(2m). Positions 2N-2m-1 to 2N-2 hold the remainder of the information
polynomial times x^(2m) modulo g(x), highest power first. Position 2N-1 is the
XOR of all other positions.

The syndrome of a word c is 2m+1 bits, ``{P, S3, S1}`` from bit 2m down:

- S1 = Σ c_p·α^(2N-2-p) and S3 = Σ c_p·α^(3(2N-2-p)) over p < 2N-1;
- P = XOR of all 2N bits.

Element values are the usual polynomial-basis bit vectors (bit k is the
coefficient of α^k).

Decoding decision
-----------------

Each decode is a t = 2 bounded-distance decode of one syndrome. Its outcome is
fixed by this table (X = α^(2N-2-p) is the locator of position p):

.. list-table::
   :header-rows: 1

   * - S1
     - S3
     - P
     - Outcome
   * - 0
     - 0
     - 0
     - zero syndrome, nothing to do
   * - 0
     - 0
     - 1
     - flip position 2N-1
   * - 0
     - not 0
     - any
     - reject
   * - not 0
     - S1³
     - 1
     - flip the position whose locator is S1
   * - not 0
     - S1³
     - 0
     - flip that position and position 2N-1
   * - not 0
     - not S1³
     - 0
     - if x² + S1·x + (S3 + S1³)/S1 has two distinct nonzero roots X1 and X2, flip
       their positions, else reject
   * - not 0
     - not S1³
     - 1
     - reject

A decode that flips at most two positions and passes this table is a
candidate, and goes on to the reliability rule and the arbitration below.

Braid code and window
---------------------

Blocks are N by N bits, B(i)[row][column]. Row r of the pair (B(i-1), B(i)) is a
codeword whose position p < N is B(i-1)[p][r] (column r of the older block) and
whose position p ≥ N is B(i)[r][p-N] (row r of the newer block). Columns 0 to
N-2m-2 of every row of B(i) are payload and the last 2m+1 columns are parity,
so the encoder of row r of B(i) takes column r of B(i-1) and the payload of row
r as its information bits.

The transmitter starts with B(-1) all zero and never restarts. The receiver
decodes no pair whose older block it does not hold (see Start and
discontinuity).

Blocks are numbered by the receiver in arrival order, n = 0, 1, 2 and so on from
``rst_n``. Block n is filled into window slot n mod 8. While block n fills:

- W5 to W0 are blocks n-1 to n-6, and block n-7 drains;
- pair b (b = 0 to 4) is (W_b, W_b+1), whose syndromes live in store
  (n-5+b) mod 8;
- the leading store (n mod 8) holds pair (n-1, n): W5's column part and the
  rows of block n as they are filled;
- the column accumulator ((n+1) mod 8) collects the column part of block n;
- the retiring store ((n+2) mod 8) holds pair (n-7, n-6), which was pair 0
  in the previous interval.

Each window position holds the channel hard decision, the reliability mark and
the flip state. The output bit is hard XOR flip. Every store entry holds the
syndrome of the word made of hard XOR flip over the positions that it covers
and that have been filled. All updates of a store entry are XORs, so any number
of updates that meet in one clock on one entry all take effect.

Fill
----

The interleaver delivers row writes of N/16 rows. The last write of a block
completes it. At a write, each row's hard bits and reliability marks are
stored, its flip states are cleared, its syndromes are XORed into the leading
store (entry r) and each of its bits is XORed into the column accumulator
(entry c, as position r of codeword c).

Schedule
--------

A shift moves the window from one block to the next. A regular shift happens
in the clock after the write that completes a block, and a forced shift
happens while the window flushes (see Flush). Both advance the roles by one in
the same way: the leading store becomes pair 4, the column accumulator becomes
the leading store, pair 0 becomes the retiring store, and the retiring store,
already checked and cleared, becomes the column accumulator.

Each interval between shifts has exactly 16 issue slots, which take 16
consecutive clocks starting with the shift clock (the first clock with the new
roles). Every interval is at least 16 clocks long, because a block takes 16
writes and a forced shift waits for the 16 slots of the interval before it.
Slot s = 0 to 15 has issue clock k = s mod 8, so the two iterations of an
interval each visit the eight tiles once. The decoder pipeline advances only
in issue slots, and commits are applied only in issue slots, so every rule
below is stated in slots, and the result of decoding does not depend on the
number of idle clocks between intervals.

At slot s, lane e (0 to N/8-1) of bank b reads entry r = kN/8+e of the store of
pair b. The read sees every update that has landed in earlier slots. The
decode commits DECODE_DEPTH = 11 slots later, and its updates land at the end
of that slot. Slots count on across a shift, so a decode read late in an
interval commits in the next one, into the physical slot and store it read.

A bank reads only when both blocks of its pair are held and the newer one does
not start after a discontinuity. An empty slot (see Flush) holds no block.

Bank gating, when ``GATE_EN`` is set, decides at slot 0 and at slot 8 for the
eight slots of that iteration. The decision is taken on each store's zero flag,
which is registered in issue slots from the store's registered entries, so at
slot s it shows the store after every update that landed up to slot s-3 (as a
read at slot s-2 would see it). A bank whose flag shows an all-zero store at
slot 0 or slot 8 reads nothing during that iteration. Bank 4 is never gated at
slot 0, because its store took fill writes up to the clock before the shift,
which its zero flag does not show yet. These rules make the schedule depend
only on the block sequence and its syndromes, never on timing.

For a candidate of bank b at entry r, a position p < N is a column-part flip of
bit W_b[p][r], and p ≥ N is a row-part flip of bit W_b+1[r][p-N].

Reliability rule
----------------

A candidate is rejected when any position it flips is marked reliable. The
overall parity position counts like any other.

Arbitration
-----------

The surviving candidates of one slot, read at slot t and committing at slot
t+11, are taken through these rules in order. A dropped decode is retried at
its entry's next read, if there is one.

1. Early stale drop. A decode is dropped when any update of its entry lands in
   slots t to t+8. Own and crossing updates count, and nothing clears this
   state. (The discarded updates of rule 5 would only touch stores that are
   never read.)
2. Budget. Taking lanes in increasing order, each bank admits a decode while
   its row-part flips so far in this slot stay within COMMIT_BUDGET = 8 and its
   column-part flips stay within 8. A decode that does not fit is dropped whole
   and the next lane is tried. The budget counts every decode that rule 1
   leaves, including those that rule 3 drops later.
3. Late stale drop. A decode admitted by rule 2 is dropped when any update of
   its entry lands in slot t+9 or t+10. The budget that it took is not given
   to another lane.
4. Same-slot rule. After rules 1 to 3, a decode of bank b+1 at entry c is
   dropped when a decode of bank b left by rules 1 to 3 in the same slot at
   entry r flips W_b+1[r][c] for any r (bank b updates entry c), or when the
   bank b+1 decode flips W_b+1[r][c] for a row r that is the entry of such a
   bank b decode (bank b+1 updates entry r of bank b). The decodes of bank b
   used here are those left by rules 1 to 3, before rule 4 is applied to bank
   b itself, so the rule does not chain.
5. Commit. Each remaining decode toggles the flip state of its positions, XORs
   its read syndrome into its own entry, and for each flipped bit XORs the
   bit's contribution into the crossing entry. A row-part flip of W_b+1[r][c]
   updates entry c of pair b+1 at position r. A column-part flip of
   W_b[p][r] updates entry p of pair b-1 at position N+r. Bank 0 has no pair
   below, so its column-part crossing updates are discarded, and such a flip
   marks W0 uncorrectable. Bank 4's row-part crossing updates go to the
   leading store.

Rules 1 and 3 together drop a decode for any update of its entry that lands
in slots t to t+10, so no decode acts on a syndrome that changed after its
read.

The contribution of a one at position p is ``{1, α^(3(2N-2-p)), α^(2N-2-p)}``
for p < 2N-1 and ``{1, 0, 0}`` for p = 2N-1.

No bit is flipped twice in one slot under these rules, so the toggles and the
XORs of one slot never cancel by accident.

Retirement, drain and flags
---------------------------

Decodes issued in the last 11 slots of an interval commit in slots 0 to 10 of
the next one. The retirement slot is RETIRE_SLOT = 13: the decode depth (10
slots up to the select stage), one slot for the budget stage and two slots of
zero-flag latency. At slot 13 the retiring store is checked for zero on its
zero flag, which then shows every late commit, and it is cleared in the same
slot. No commit addresses a store at or after its check. The drain of the
leaving block starts in the clock after slot 13 and reads its flip states,
whose last update landed at slot 10. The block is counted once its last row
has drained (see Registers).

A block is flagged uncorrectable when any of these holds:

- the store of its own row pair (its pair with its predecessor) retired
  nonzero;
- the store of its column pair (its pair with its successor) retired nonzero;
- a bank 0 column-part flip hit it while it was W0;
- any of its fill writes carried an erasure mark;
- it carries a start mark (it is the first block after ``rst_n`` or after a
  discontinuity), or its successor slot does;
- it is in one of the six slots below the filling slot when the first write of
  a missed frame arrives.

A pair that was never decoded has no retirement check. The two blocks around
it are flagged by the start-mark rule. The six slots below the filling slot
hold the frame before the missed frame, because a block leaves only after the
shift that the next frame's first block completes. After a flush they hold what
the forced shifts left there.

Every block that is not flagged must equal the transmitted block, with two
limits. Beyond the code's correcting power, a miscorrection can leave a wrong
block unflagged. When the samples of every enabled core freeze inside a frame
whose alignment words matched, at values whose bits form a codeword braid (all
zeros or all ones, for example), and the freeze ends before the next alignment
word, the blocks of that frame that are filled only from frozen samples can
leave unflagged and wrong. Nothing in the stream tells them from legitimate
data. A freeze that lasts over the next alignment word makes the next frame a
missed frame, which flags the frame of the freeze whole. The limit also
covers a freeze after which the read side resynchronizes at the next frame
boundary instead of reading the next frame, because then no frame after the
freeze is judged.

Early end: when ``GATE_EN`` is set and the zero flags of all five active
stores show zero at any slot from RETIRE_SLOT on, no further reads are issued
in the interval. This changes no decision, because no decode in flight can
then commit.

Latency
-------

A block leaves the window at the sixth shift after the one that its completing
write makes, so its latency follows the shifts and never the error load. In
steady traffic that is six intervals plus fixed pipeline delays. Through a
resynchronization the forced shifts keep the cadence (see Flush). At full size
(N = 128), the time from a block's last input symbol (on the latest lane) to
its last payload bit must be at most 200 clocks at the maximum skew, for every
block read with every enabled lane in time. When the latest lane's skew drops,
the flagged frames read until the lag rule resynchronizes can take up to the
skew limit longer. The reduced build's frames carry 16 overhead clocks, and it
takes 203 to 210 clocks with three cores.

Start and discontinuity
-----------------------

After ``rst_n`` no slot holds a block. The first block after ``rst_n``, and the
first block after every discontinuity reported by the deskew, carries a start
mark. The pair of a start-marked block with its predecessor is never decoded
and never checked.

Flush
-----

When the deskew read side decides to resynchronize (for any cause in Deskew
and lane reorder), the frame it has just read is the last before the
synchronization gap, and all six of its blocks are filled. The window flushes
from the clock after the write that completes the last of them, or from the
clock after the decision when that comes later, until the first write of the
next block. At full size the decision always comes first. At reduced size the
16 overhead clocks of a frame put the decision after that write.

While the window flushes, the scheduler makes a forced shift in every clock in
which no write arrives and slot 15 of the current interval is issued or has
been issued. Like a completing write, a forced shift makes the next clock the
shift clock, with slot 0 and the new roles. A forced shift takes no write. The
filling slot that it passes over enters the window as W5, empty and
start-marked, and the next slot becomes the filling slot. An empty slot is
never filled, decoded, checked or drained, and every pair that holds one is
never decoded. The block just before an empty
slot is flagged by the start-mark rule of Retirement, drain and flags, because its
column pair was never checked.

Forced shifts come every 16 clocks, so the blocks that were in the window leave
one by one at or above the steady rate, and after seven forced shifts the
window is empty. The first block after the gap carries the start mark and is
filled into the filling slot that the last shift left. It finds the blocks that
have not left yet below it, behind the empty slots of the gap. A block's first
write ends the flush, so no forced shift ever cuts a block. An input that stops
(``in_valid`` low) is a stall and not a discontinuity, and the blocks in the
window wait for it.

Output
------

The drain passes the payload of each row (columns 0 to N-2m-2, hard XOR flip)
in row order. Six blocks form a frame, starting with the block that carries the
frame-start mark. The payload bits of a frame are numbered in block, row,
column order, and bit q goes to beat q div (N²/16), tdata bit q mod (N²/16).
At full size a frame has 85,248 bits, or 83 full beats and a last beat with 256
valid bits (``tkeep`` 0x0000_0000_FFFF_FFFF at byte granularity, the low 32
bytes). At reduced size a frame is exactly 57 beats of 64 bits, all bytes kept.
Unused bits of the last beat are zero.

``tuser[0]`` is set on every beat that holds a bit of a flagged block.
``tuser[1]`` marks a beat that closes a frame early. Such a beat always has
``tlast`` set.

Blocks that arrive when no frame is open are dropped and counted in
``OUT_DROPPED_BEATS`` by the beats they would have filled.

The output FIFO holds OUT_FIFO_DEPTH = 128 beats. A beat is written when the
FIFO holds fewer than 127 beats, or when it is the last beat of a frame and the
FIFO holds 127. A beat that is not the last of its frame and arrives at 127
is written as a closing beat (its own data, ``tlast`` and both ``tuser`` bits
set), and the rest of its frame is dropped. A beat that arrives at 128 is
dropped with the rest of its frame. Every dropped beat is counted, and every
closed or dropped frame counts once in ``OUT_TRUNCATIONS``. Output resumes with
the next frame.

Frame
-----

Each core carries frames of its own. A frame is 256 overhead bits followed by D
data clocks of coded bits, with D = 96 with four cores and D = 128 with three.
Frames are defined on the DP symbol stream of a core:

- the alignment word (64 bits) is on the sign bits of DP symbols 0 to 15 of the
  frame, bit 4i+j on symbol i, component j (0 XI, 1 XQ, 2 YI, 3 YQ);
- the lane marker (64 bits) is on the sign bits of DP symbols 16 to 31 in the
  same way;
- every other overhead bit is zero: DP symbols 32 to 63 in QPSK, and the b1
  bits of DP symbols 0 to 31 in 16QAM;
- data starts at DP symbol 64 (QPSK) or 32 (16QAM), which is the start of the
  next clock once the frame is aligned.

The alignment word is 0xB5C6_3E0F_4A93_D271, sent from bit 0.

.. list-table:: Lane marker
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - logical core ID (0 to 3)
   * - 4
     - modulation (0 QPSK, 1 16QAM)
   * - 5
     - three-core frame
   * - 7:6
     - zero
   * - 23:8
     - frame count, wraps
   * - 47:24
     - zero
   * - 63:48
     - check, the complement of the XOR of bits 15:0, 31:16 and 47:32

The data clocks of a frame, read from the four logical cores together, hold six
whole blocks. With four cores, data clock d of a frame holds row write d mod 16
of block d div 16. With three cores the gearbox turns 4 clock words into 3 row
writes (see Interleaver).

Frame aligner
-------------

Each aligner works on the sign bits of its core's soft bits. Every clock it
compares the alignment word against every DP symbol offset at which a frame
could start in this clock, counting the bits that differ. A match has at most
``AW_TOL`` differing bits.

- Hunt: the first match moves to check with a count of 1. When several
  offsets match in one clock, the lowest offset is taken.
- Check: the next frame start is expected exactly one frame later at the same
  offset. A match there increments the count, and ``LOCK_CNT`` matches in a row
  lock the lane. A miss returns to hunt, and the search starts again in the
  next clock at every offset.
- Lock: every expected start is checked. ``UNLOCK_CNT`` misses in a row return
  to hunt. A single match resets the miss count.

A change of the active modulation or core count sends every aligner back to
hunt at once.

The frame length is (256 + D·N²/64) / b DP symbols, with b the bits per DP
symbol of the active modulation and D from the active core count.

In lock the aligner emits the data clocks of each frame realigned to clock
boundaries, with a frame-start mark on data clock 0 and the erasure mark of the
combiner. Every data clock of a frame whose alignment word missed in lock also
carries a missed mark, and its soft bits are emitted as they came. The deskew
judges the frame on the marks of every lane that serves it (see Deskew and lane
reorder). The aligner decodes the lane marker of every frame. A marker whose check
field is right gives the frame count, and otherwise the count is the previous
one plus one. Until the first right check after locking, the lane has no frame
count and the deskew does not use it.

The core ID is read from the markers of the frames in lock whose alignment
word matched. The frame whose alignment word completes the lock is in lock, so
its marker gives the frame count and counts toward ``ID_PERSIST``. Such a marker counts when its ID field is below 4 and check bits
48 to 51 are right for bits 0 to 3, that is, check bit 48+k is the complement
of the XOR of bits k, 16+k and 32+k. Every other marker is skipped, and it
neither extends nor restarts a run. A core ID is accepted after
``ID_PERSIST`` counted markers with the same ID, and a counted marker with
another ID starts a new run of one. An accepted ID stays until the lane
unlocks or a different ID has been accepted. The core ID and the frame count
become invalid at unlock.

The ID needs only its own columns of the check because at the 16QAM threshold
(about 14.7 dB Es/N0) an overhead sign bit sits on an inner level and is wrong
with a probability of about 7.6e-3. A whole marker is then right in about 62%
of frames, while its ID columns are right in about 89%.

Deskew and lane reorder
-----------------------

Every locked lane writes its data clocks into a buffer of 128 data clocks. A
read side reads all lanes in lockstep, one frame at a time, on its own frame
timer that advances on valid input clocks. At synchronization, the read side
is set so that it reads data clock 0 of a frame ``READ_MARGIN`` valid clocks
after the latest locked enabled lane wrote it.

For each frame, logical lane l is served by the physical lane whose accepted
core ID is l. It is used when that lane is locked and its data clock 0 of this
frame count is in the buffer in time. Otherwise the lane is replaced by erased
soft bits with the erasure mark for the whole frame. A lane that relocks at the
same skew rejoins at the next frame that it has in time.

The skew limit is 32 clocks in QPSK and 64 in 16QAM (2,048 DP symbols at full
size). The read side decides every frame at its read time, and instead of
reading it, resynchronizes at that frame boundary when:

- the late-lane rule below finds a late lane within the skew limit;
- the lost rule below finds the last ``LOST_FRAMES`` frames read without a
  usable lane;
- every usable lane's data clock 0 of the next frame was written more than
  ``READ_MARGIN`` + 8 valid clocks before the read side will read it, which
  keeps the latency bound after a late lane relocks earlier;
- software writes ``CTRL.RESYNC``.

The late-lane rule decides frame R over the lanes that take part (see the edge
rules below). Each of them has a lead for R, and the spread is the largest of
these leads minus the smallest. A lane that takes part and is not in time for R
is late. When some lane is late:

- with the spread at most the skew limit, the read side resynchronizes;
- with the spread above the skew limit, every late lane is in skew overflow,
  and frame R is read with those lanes substituted.

For example, in QPSK with ``READ_MARGIN`` at 4, leads of 5, 5, 5 and 37
resynchronize (spread 32), and leads of 5, 5, 5 and 38 put the fourth lane in
overflow (spread 33). A lane in overflow stays substituted as long as it is
late. Each decision in which some lane is in overflow that was not in overflow
at the decision before raises ``SKEW_OVERFLOW`` and counts once in
``SKEW_OVERFLOWS``. A resynchronization leaves the overflow state of the lanes
as the last decision found it.

Two locked enabled lanes with the same accepted core ID, or an accepted ID not
below the number of enabled cores, raise ``ID_ALARM``, and every lane involved
is erased. A lane that is not
locked or has no accepted ID yet raises no alarm, and its logical lane is
simply missing. The ID checks run in every clock, so ``STATUS.ID_ALARM`` and
the interrupt also show a duplicate that lasts only between two boundaries. The
lanes of a frame are erased by the check in its boundary clock.

The lanes checked are those enabled in the active set. The number of enabled
cores that bounds an ID is taken at every read-side frame boundary, including
those of the timer that runs while the read side is not synchronized, and it
is the count that was active when the samples that the read side takes in that
clock entered the sample ports (8 clocks earlier, see Configuration and
apply). A synchronized read side therefore moves the bound one frame after the
load. Every lane that held an ID under the old count has dropped it by the time
the bound moves, because its aligner went back to hunt at the first sample
under the new count, so a core-count change alone raises no alarm.

Every resynchronization is a discontinuity, reported with the first block of
the next frame. The read side never stops inside a frame, so every frame it
starts has six blocks.

The deskew counts time in valid clocks. These rules fix the edges:

- The read time of frame F is the valid clock in which its data clock 0 is
  read. A lane's lead is the read time minus the valid clock in which the lane
  wrote its data clock 0 of F. The lane is in time when its lead is at least 1
  and at most ``READ_MARGIN`` plus the skew limit.
- A lane writes a data clock in the valid clock in which the word that follows
  the word holding its first DP symbol entered. With a frame that starts on a
  word boundary, that is one valid clock after the word that holds the whole
  data clock.
- ``READ_MARGIN`` is used clamped to 1 to 48, because a margin of 0 would
  resynchronize at every frame and one above 48 would overrun the buffer.
- Synchronization takes the first frame start written by a locked enabled
  lane with a frame count (the lowest physical lane on a tie) as frame F. The
  latest start of F written within the skew limit after it sets the time t,
  and frame F+1 is read at t plus one frame length plus ``READ_MARGIN``. The
  read side sends nothing while it synchronizes.
- The lead that enters the spread is taken from the newest frame start that
  the lane wrote before the read time of R, which must be of frame R-1, R or
  R+1. It is the read time minus the valid clock of that start, less one frame
  length for R-1 and plus one for R+1, with the frame length that times frame
  R. Whether the lane is in time is judged on its start of R alone.
- A lane takes part in the spread, the late-lane rule and the overflow only
  when it has written, since it last locked, the frame start of the frame
  just read (R-1). That start is looked for among the lane's three newest
  frame starts in its current lock, which hold it whenever the lane's newest
  start is of frame R-1, R or R+1 and its counts run on. A lane that relocks therefore joins
  these rules at the boundary after its first frame start, and that frame is
  read with the lane substituted if it is not in time.
- The lag rule applies only when every enabled lane is in time and mapped.
- The decision of frame R takes every lane as it is at the read time of R. A
  lane is locked for R when it is locked with a frame count in the valid clock
  of the read time, and its frame starts are those it wrote in its current
  lock before that clock. Its accepted core ID is the one it held in the
  boundary clock of R, the last valid clock before the read time. An ID
  accepted from the marker of frame F is held from the valid clock in which
  the lane writes data clock 0 of F, so it maps the lane for R when that write
  came before the read time of R.
- A lane is usable for frame R when it is enabled, locked for R and in time
  for R, and its accepted core ID maps it to a logical lane without an
  ``ID_ALARM``. A lane that missed the alignment word of R and stayed locked
  is still usable for R. A frame that is read with no usable lane is lost, so
  every logical lane of it is substituted.
- Frame R is a missed frame when it is read with at least one usable lane and
  every lane that serves a logical lane at its data clock 0 carries the missed
  mark there. Every data clock of a missed frame leaves with every logical lane
  erased (soft bits zero, erasure mark), and its data clock 0 carries the
  frame's missed mark to the interleaver, which flags the frame before it (see
  Retirement, drain and flags). The lanes stay usable, so a missed frame is not
  lost. A frame in which any serving lane matched its word is read as it was
  written, also on the lanes that missed, because a single noisy word leaves the
  data clocks of its frame where they were.
- The lost rule resynchronizes at the decision of frame R when the last
  ``LOST_FRAMES`` frames read before R were all lost and were all read since
  the last synchronization. ``LOST_FRAMES`` at 0 acts as 1. A lane that is
  locked and in time but still waits for its ID is not usable. After a change
  of modulation or core count, a ``LOST_FRAMES`` below ``ID_PERSIST`` can
  therefore resynchronize the read side while the IDs are being accepted.
  Those frames are erased either way.
- A locked lane whose newest frame start is not of frame R-1, R or R+1, or
  was written 511 or more valid clocks before the read time, has no lead. It
  is substituted and takes no part in the spread, the late-lane rule or the
  overflow.
- Data clocks that a lane never wrote in a frame it started (because it
  unlocked) are substituted.
- A lane that unlocks on missed frame starts writes every data clock of the
  frames before the missed start. The miss is judged in the valid clock of the
  word that holds the first DP symbol of data clock 0 of the missed frame. At
  full size, where the overhead takes one clock, the last data clock before
  the missed start is therefore written in the valid clock in which the
  overhead word of the missed start entered.
- The first frame after the initial synchronization also carries the
  discontinuity mark.
- A lane that is locked with a frame count takes part in the late-lane rule
  even before its core ID is accepted.
- After a resynchronization, the search for frame F looks only at frame starts
  written from the frame boundary at which it was decided.
- ``RESYNCS`` does not count the first synchronization after ``rst_n``.
- At the frame boundary where an apply loads, the read side decides that frame
  with the old settings and lane states, and times and reads it with the old
  frame length and core count. Idle clocks between the boundary and the read
  time do not change this, also for a lane whose core the apply stops. The
  new settings govern the frames from the next boundary on. ``REL_THR`` is
  such a frame setting, so it marks the bits
  of the frames read from the boundary after the load on, and the frame read
  at the load boundary keeps the old value. The change of modulation or core
  count then sends the aligners to hunt, and the data clocks they no longer
  write are substituted.

Synchronized state
~~~~~~~~~~~~~~~~~~

The read side is either synchronized or not, and ``STATUS.DESKEW_SYNCED``
shows which in every clock. The state decides when an apply loads and whether
``CTRL.RESYNC`` has an effect. Its edges are counted in clocks, idle ones
included, and a valid clock is placed in the clock in which the read side
takes it (see Configuration and apply).

- The read side enters the synchronized state in the clock after the frame
  boundary that precedes the read time of frame F+1. Without idle clocks in
  between, that is the read time of F+1. Idle clocks between that boundary
  and the read time are synchronized clocks.
- Every frame R that a synchronized read side decides has a decision clock,
  the clock in which the read side takes the third valid clock after the read
  time of R. The automatic rules are judged on the read time, and
  ``CTRL.RESYNC`` joins the decision up to the decision clock.
- When the decision of frame R is to resynchronize, the read side leaves the
  synchronized state in the clock after the decision clock of R, and frame R
  is not read. Idle clocks after the decision clock are not synchronized.
- The read side is not synchronized in a clock in which ``rst_n`` is low, and
  no such clock is a frame boundary. After ``rst_n`` rises, the read side
  synchronizes and enters the synchronized state as after a
  resynchronization.

``CTRL.APPLY`` and ``CTRL.RESYNC`` are taken in the clock after the access
phase of their write. These rules depend on the state in the clock a request is
taken:

- A ``CTRL.RESYNC`` taken in a synchronized clock joins the decision of the
  first frame whose decision clock is that clock or a later one, and that
  frame is not read. Any number of requests and automatic rules that meet in
  one decision make one resynchronization. A ``CTRL.RESYNC`` taken in a clock
  that is not synchronized has no effect.
- An apply loads in the first clock, from the one in which it is taken, that
  is a frame boundary or is not synchronized. An apply taken between the read
  time of R and a decision clock that resynchronizes therefore loads in the
  clock after that decision clock.
- An apply that loads before the frame boundary that precedes the read time
  of F+1 governs the search and every frame from F+1 on, and the read time of
  F+1 stays as the synchronization fixed it. An apply that loads in that
  boundary clock is a load at a frame boundary, so F+1 is decided and read
  with the old set. A frame start that is written in the load clock, or after
  it from samples that entered before the load, may be judged by the search
  with either ``CORE_EN``, the one before the load or the one after it. The
  design judges it with the one before, the set its samples entered with, so
  it takes such a start from a core that the apply stops. A core that the
  apply enables writes no start in those clocks, because its aligner starts
  in hunt.

For example, take a run without idle clocks in which the frame boundary that
precedes the read time of F+1 is clock 1000. The read side is synchronized
from clock 1001, the read time of F+1. The decision clock of F+1 is 1004, and
no automatic rule resynchronizes there.
Each row gives the outcome of a single apply or a single ``CTRL.RESYNC``
taken in that clock with no other request.

.. list-table:: Entering the synchronized state
   :header-rows: 1

   * - Clock
     - ``DESKEW_SYNCED``
     - Apply taken
     - ``CTRL.RESYNC`` taken
   * - 997 to 999
     - 0
     - loads in the same clock, and F+1 is decided and read with the new set
     - no effect
   * - 1000 (frame boundary)
     - 0
     - loads in 1000, and F+1 is decided and read with the old set
     - no effect
   * - 1001 (read time of F+1) to 1004 (decision clock of F+1)
     - 1
     - loads at the frame boundary that precedes the read time of F+2
     - joins the decision of F+1 in 1004, and the read side is not
       synchronized from 1005
   * - 1005
     - 1
     - loads at the frame boundary that precedes the read time of F+2
     - joins the decision of F+2

Later in the same run, frame R has its read time in clock 2000, so its frame
boundary is clock 1999 and its decision clock is 2003. The lost rule
resynchronizes at R, so the read side is not synchronized from clock 2004.

.. list-table:: Leaving the synchronized state
   :header-rows: 1

   * - Clock
     - ``DESKEW_SYNCED``
     - Apply taken
     - ``CTRL.RESYNC`` taken
   * - 2000 (read time of R) to 2003 (decision clock of R)
     - 1
     - loads in 2004, and the new set governs the search and the frames from
       the next F+1 on
     - joins the decision of R, which makes one resynchronization
   * - 2004 to 2008
     - 0
     - loads in the same clock, with the same outcome as in 2004
     - no effect

Interleaver
-----------

The interleaver numbers the rows of a frame r' = 0 to 6N-1. Row r' is row
r' mod N of block r' div N. Row r' is cut into eight segments of N/8 bits, and
segment s (columns sN/8 to sN/8+N/8-1) comes from logical tributary
(r' + s) mod T, with T = 8 for four cores and T = 6 for three.

Each logical tributary is a bit stream, its data clocks in order and each clock
word's tributary bits in order. Within one row write, the segments that take
tributary t are listed by row and then by segment, g of them. The write takes
the next g·N/8 bits of the stream, and bit i of those goes to the
(i mod g)-th listed segment at column offset i div g within the segment. With
four cores g is N/16 in every write, so each write takes exactly one clock
word from every core. With three cores every three writes take four clock words
from every core.

A row write carries the block-start mark on its first write of a block, the
frame-start mark on the first write of a frame, the erasure mark when any bit
in it is erased, and the discontinuity mark on the first write of a frame after
a resynchronization. The first write of a missed frame also carries the missed
mark.

When the read side resynchronizes, the interleaver tells the window to flush
(see Flush) with a strobe that carries no write. The strobe comes in the clock
after the last write of the frame just read, or in the clock after the read
side's decision when that is later. The decision comes 3 valid clocks after the
read time of the frame that is not read, which at full size is before that
last write, and at reduced size, where the overhead spans 16 clocks, after it.
A late strobe only adds idle clocks between intervals, so the decoding does not
depend on its clock (see Schedule).

Every row write also carries the core count of its frame. A block keeps the
core count of the frame it came from, and the drain assigns each position to
logical core t div 2, where t is the tributary that this map gives the
position with T from that core count. The setting in force when the block is
filled or drained does not matter, so the frame in which an apply changes the
core count is counted with the map it was read with.

Configuration and apply
-----------------------

Every field of the CFG registers is shadowed. Software writes the shadow set and
then ``CTRL.APPLY``. The apply is taken in the clock after the access phase of
the write, and the active set takes the shadow values in the first clock from
then on that is a frame boundary of the deskew read side or in which the read
side is not synchronized (see Synchronized state). ``STATUS.APPLY_PENDING`` is
high from the clock in which the apply is taken up to and including the load
clock. A shadow write in the same clock as the load is not taken into that
load. A write of ``CTRL.APPLY`` whose access phase falls in a clock in which an
apply is pending, the load clock included, changes nothing.

A sample word is demapped, quantized and framed with the active set of the
clock in which it enters the sample ports, so a set loaded in clock L governs
the words that enter from clock L+1 on. Words already inside the front end keep
the settings they entered with, and so do the data clocks made of them.

The front end is 8 clocks deep from the sample ports to the deskew read side
(2 clocks in the combiner, 5 in the aligner and 1 at the buffer write). These
are clocks, idle ones included, because every stage is a register. A read-side
frame boundary is the clock in which the read side takes the last valid clock
of a frame, the one before the read time of the next frame. When the samples of
that valid clock entered in clock e, the load
is in clock e+8 and the new set governs the words that enter from clock e+9 on.
For example, when the last valid clock of a frame entered in clock 1000, the
set loaded at the boundary after it governs the words from clock 1009, whether
or not idle clocks follow clock 1000.

A change of modulation or core count breaks traffic, because the far end
changes its frames too. Each aligner goes back to hunt at the first valid word
whose modulation or core count differs from that of the valid word before it,
and the hunt takes only alignment words that start in words entered under the
new settings. A lane is still locked in the valid clock of that first word
under the new settings and in hunt from the next valid clock, and it drops its
accepted ID at that word.
An aligner writes a data clock when it takes the word that follows the one
holding the first DP symbol of that data clock, so a data clock is written only
when that word entered under the same settings. With the ports skewed by part
of a clock, a data clock whose symbols entered partly before and partly after
the load is therefore never written, and it is substituted in the frame being
read like any data clock that an unlocked lane did not write (see Deskew and
lane reorder). Every data clock that is written was demapped with one set.
Lanes relock, the blocks in between are flagged, and the decoder never stops.

A core with its ``CORE_EN`` bit clear is stopped: its combiner, aligner and
deskew write side are clock-gated and it takes no part in core-ID checks.
It leaves the core-ID checks in the clock after the load, but the samples it
took before the load still pass through its aligner and are written, because
they keep the settings they entered with. Once those samples have left, the
lane leaves lock and the aligner of a stopped core is held in reset, so a core
that is enabled again starts in hunt. This holds however short the stop, also
when the core is enabled again before those samples have left (an apply
followed closely by ``presetn``, for example), because the samples of the
stopped clocks are lost. A lane that leaves lock because its core was stopped
raises no ``LOCK_LOST``. With three enabled cores the block runs in three-core
mode.

Registers
---------

All registers are 32 bits wide on word addresses. Reads of unmapped addresses
return zero with ``pslverr`` set, and writes to them are ignored with
``pslverr`` set. Writes to read-only registers and bits are ignored without an
error.
``pstrb`` is honoured on every writable register, ``CTRL`` and
``IRQ_STATUS`` included. ``pready`` is high outside reset, so
every transfer takes two clocks. A read returns the register as it stands in
the setup phase of the transfer.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ID
     - RO
     - [31:16] 0xCFEC, [15:8] major version, [7:0] minor version, so
       0xCFEC_0100 for version 1.0
   * - 0x004
     - BUILD
     - RO
     - [7:0] N, [15:8] engines, [23:16] COMMIT_BUDGET, [31:24] DECODE_DEPTH
   * - 0x008
     - CTRL
     - WO
     - [0] APPLY, [1] RESYNC, [2] SNAPSHOT, [3] SNAPSHOT_CLEAR. Each is a
       one-clock pulse, and reads return zero.
   * - 0x00C
     - STATUS
     - RO
     - [0] APPLY_PENDING, [1] DESKEW_SYNCED (the read side is synchronized,
       see Synchronized state), [7:4] LANE_LOCKED per physical core, [11:8]
       CORE_FAULT, [15:12] ID_ALARM, [23:16] accepted core ID of physical core
       p at [17+2p:16+2p]
   * - 0x010
     - CFG_MODE
     - RW
     - [0] MOD (0), [7:4] CORE_EN (0xF), [8] GATE_EN (1). ``CORE_EN`` must
       have three or four bits set.
   * - 0x014
     - CFG_ALIGN
     - RW
     - [5:0] AW_TOL (6), [11:8] LOCK_CNT (3), [15:12] UNLOCK_CNT (4), [19:16]
       ID_PERSIST (3)
   * - 0x018
     - CFG_DESKEW
     - RW
     - [7:0] READ_MARGIN (4), [15:8] LOST_FRAMES (4)
   * - 0x01C
     - CFG_QUANT
     - RW
     - [1:0] REL_THR (3), [6:4] EWMA_SHIFT (3), [15:8] BER_EDGE (8)
   * - 0x020
     - CFG_FAULT
     - RW
     - [15:0] FAULT_LEVEL (2048), [23:16] FAULT_ENTER (4), [31:24] FAULT_EXIT (8)
   * - 0x030 to 0x040
     - ACTIVE_MODE to ACTIVE_FAULT
     - RO
     - the active set, same layout as 0x010 to 0x020
   * - 0x080
     - IRQ_RAW
     - RO
     - pending sources
   * - 0x084
     - IRQ_EN
     - RW
     - enables (0)
   * - 0x088
     - IRQ_STATUS
     - RW1C
     - IRQ_RAW and IRQ_EN. Writing a one clears that raw bit.
   * - 0x100 to 0x177, 0x180 to 0x1C7
     - counters
     - RO
     - snapshot values, see below. 0x178 and 0x17C are unmapped.
   * - 0x200 to 0x21C
     - NOISE_VAR[0..7]
     - RO
     - [15:0] E >> 8 of tributary t, live

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - UNCORRECTABLE: a block left flagged
   * - 1
     - SKEW_OVERFLOW
   * - 2
     - OUT_TRUNCATED: a frame was closed early or dropped
   * - 3
     - LOCK_LOST: an enabled lane left lock
   * - 4
     - CORE_FAULT: a core became faulted
   * - 5
     - ID_ALARM
   * - 6
     - RESYNC
   * - 7
     - APPLY_DONE

A source that fires in the same clock as a write-one-to-clear of its bit stays
pending.

Counters are 48 bits and saturate. Each has a LO word (bits 31:0) at its
address and a HI word (bits 47:32) at the address plus 4. Reads return a
snapshot, which ``CTRL.SNAPSHOT`` takes of all counters in one clock, so a set
of reads is consistent. ``CTRL.SNAPSHOT_CLEAR`` takes the snapshot and clears
the counters in the same clock. An event in that clock is counted in the new
period. ``CTRL.SNAPSHOT`` and ``SNAPSHOT_CLEAR`` act in the access phase of
their write, so a read whose setup phase follows at once returns the new
snapshot.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
   * - 0x100 + 8l
     - CORR_ONES[l], bits of logical core l output as one that the decoder
       flipped, over all N positions of every drained row
   * - 0x120 + 8l
     - CORR_ZEROS[l], the same for bits output as zero
   * - 0x140
     - BLOCKS_DECODED, blocks drained
   * - 0x148
     - BLOCKS_UNCORRECTABLE, blocks drained flagged
   * - 0x150
     - SKEW_OVERFLOWS
   * - 0x158
     - RESYNCS
   * - 0x160
     - OUT_TRUNCATIONS
   * - 0x168
     - OUT_DROPPED_BEATS
   * - 0x170
     - FRAMES_OUT, frames sent with tlast
   * - 0x180 + 8t
     - BER_MARGIN[t], subset values below BER_EDGE
   * - 0x1C0
     - BER_SAMPLES, subset values counted per tributary

A drained block is counted in one clock, a few clocks after its last row has
drained. In that clock its corrected ones and zeros of every logical core are
added to ``CORR_ONES[l]`` and ``CORR_ZEROS[l]``, the block is added to
``BLOCKS_DECODED`` and, when it is flagged, to ``BLOCKS_UNCORRECTABLE``, and a
flagged block raises UNCORRECTABLE. A snapshot therefore holds the corrections
of exactly the blocks that its ``BLOCKS_DECODED`` counts since the last clear,
as long as no counter has saturated. A block counted in the clock of a
``SNAPSHOT_CLEAR`` falls whole into the new period. When ``rst_n`` falls
before a block is counted, the block is never counted.

``RESYNCS`` and the RESYNC interrupt step in the clock after
``DESKEW_SYNCED`` falls. A resynchronizing decision is not counted when
``rst_n`` is low before its decision clock, in it, or in the clock after it,
which is the clock in which ``DESKEW_SYNCED`` falls. The reset synchronizes the
read side again by itself, and that first synchronization is not counted
either. When ``rst_n`` first falls two or more clocks after the decision
clock, the decision is counted.

Resets
------

Both resets are synchronous and in the one clock domain. They can be asserted
alone or together.

``presetn`` low resets every register to its reset value, both the shadow and
the active configuration, the counters and the interrupts. It holds ``pready``
low, so no APB transfer completes, and it empties the output FIFO and holds
``m_axis_tvalid`` low. After ``presetn`` rises, the output stage discards
beats until the first beat of a frame arrives (each counted in
``OUT_DROPPED_BEATS``), so the sink sees only whole frames. An APB transfer
can start in the first clock after ``presetn`` rises.

The datapath keeps running through ``presetn``, and the active set it sees
changes like a load in the first clock that ``presetn`` is low:

- the reset values govern the words that enter from the next clock on, and a
  pending apply or a load due in that clock is dropped;
- the words that entered before keep their settings, so the words that entered
  between an apply's load and ``presetn`` keep the loaded set;
- when the modulation or core count of the words changes, the aligners go back
  to hunt at the first word under the reset values, as after an apply;
- a core that the loaded set stopped and the reset values enable again starts
  in hunt (see Configuration and apply);
- the read side is not reset, and it times and decides the frames with the
  reset values from its first boundary after the first low clock, even when
  the words it reads there entered before ``presetn``.

When ``presetn`` falls a few clocks after an apply loads, and both the load
and the reset values change the modulation or core count of the words, an
aligner whose core stays enabled therefore hunts twice, once at the first word
under the loaded set and once at the first word under the reset values.

``rst_n`` low resets the datapath from the combiners to the deframer and keeps
the registers, including the counters. While it is low the sample inputs are
ignored and no block enters the output FIFO. A beat the output stage is
offering stays offered until it is accepted, and the FIFO contents are sent.
When a frame was open in the FIFO, the output stage appends a closing beat
(zero data, all bytes kept, ``tlast`` and both ``tuser`` bits set) before any
later frame. The closing beat counts in ``FRAMES_OUT`` only. ``rst_n`` raises
no OUT_TRUNCATED for it and no LOCK_LOST for the lanes it unlocks. After ``rst_n`` rises, samples are taken in the first clock and
lanes must lock again.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one clock
     - Outcome
   * - APB write of a shadow field and the apply load
     - the load takes the old value, and the write lands in the shadow
   * - write-one-to-clear and a new event of one interrupt bit
     - the bit stays set
   * - counter snapshot and an increment
     - the snapshot holds the count before the increment
   * - counter snapshot-and-clear and an increment
     - the increment lands in the new period
   * - several updates of one syndrome entry (own, crossing, fill)
     - all land, by XOR
   * - two flips of one bit
     - cannot happen (Arbitration rule 4)
   * - fill of a slot and a flip of that slot
     - cannot happen, because a slot is filled only after its drain has read it
   * - CTRL.RESYNC and an automatic resynchronization
     - one resynchronization
   * - CTRL.RESYNC taken in the decision clock of a frame
     - the request joins that decision
   * - an apply taken in the clock after a decision clock that resynchronizes
     - the apply loads in that clock
