Batanes-LDPC interface specification
====================================

Batanes-LDPC decodes quasi-cyclic LDPC frames of 40 block columns with lifting
Z (64 in the product, 16 for layout, 4 for proofs). A frame carries 40Z code
bits. Frames enter as 5-bit LLRs on AXI4-Stream, are buffered, dispatched to
layered min-sum cores and leave in order per stream as information bits with a
status word. Firmware programs the code table and the MCS maps over APB4.

This note fixes what is visible at the ports and registers. Every width below
scales with Z unless it is given as a number.

Codes
-----

A code has M rows (4 to 10) and 40 block columns. Column c covers code bits
cZ to cZ + Z - 1. The first 40 - M columns carry the K = (40 - M)Z information
bits, and the last M columns are the parity part.

- Block (r, c) is either absent or a circulant with shift h in 0 to Z - 1.
  Check i of row r (0 to Z - 1) connects to bit (i + h) mod Z of column c.
- The parity part is a staircase. Parity column j (column 40 - M + j) may have
  blocks only in rows j and j + 1, and the last parity column only in row
  M - 1.
- A row has at most 32 blocks.
- The encoder needs both staircase blocks of every parity column. The code
  table checks only that no block lies off the staircase, so firmware must
  write them.
- The layer order is a list of M row numbers. A row may be named more than
  once, and each layer position then keeps check messages of its own. The
  decoder processes the rows in this order in every iteration.
- Each code has a min-sum offset of 0 to 3, used by every frame decoded with it.

Rate matching
~~~~~~~~~~~~~

Each MCS entry sets a shortening S and a puncturing flag.

- Shortening removes the last S information bits (positions K - S to K - 1).
  S is a multiple of 8 from 0 to 16Z (1,024 at Z = 64).
- Puncturing removes the first two information columns (positions 0 to
  2Z - 1). We write P = 2Z when the flag is set and P = 0 otherwise.
- The transmitted frame is positions P to K - S - 1 followed by positions K to
  40Z - 1, in that order, N = 40Z - S - P LLRs in all.
- The egress carries information bits 0 to K - S - 1, including the punctured
  ones.

Decoding
--------

The decoder is defined bit-exactly by the rules below. The reference model
implements them and the RTL must match it on every frame.

Number formats
~~~~~~~~~~~~~~

- Channel LLRs are 5-bit two's complement, positive meaning bit 0. The ingress
  replaces -16 by -15, so every LLR is in -15 to +15.
- The ingress inserts +15 at shortened positions and 0 at punctured positions.
- APP values are 8-bit and saturate symmetrically to -127 to +127.
- A check message R is sign and 5-bit magnitude (-31 to +31).
- The hard decision of a value is 1 when it is negative and 0 otherwise.

Layer update
~~~~~~~~~~~~

At the start of a frame every APP value equals the frame's LLR at that
position and every stored check message is 0. One iteration processes the
layers in the code's layer order. For the layer of row r with blocks at columns
c_0 < c_1 < ... < c_(w-1) and shifts h_k, each check i computes, with
b_k = (i + h_k) mod Z and A_k the APP of bit b_k of column c_k:

1. Q_k = sat127(A_k - R_old_k), where R_old_k is the message this check sent
   to block k in the previous iteration (0 in the first iteration).
2. m_k = min(abs(Q_k), 31) and s_k = 1 when Q_k < 0.
3. min1 is the smallest m_k and idx the smallest k with m_k = min1. min2 is
   the smallest m_k over k != idx, or 31 when w = 1.
4. With the code's offset o, M1 = max(min1 - o, 0) and M2 = max(min2 - o, 0).
   The product sign is S = s_0 xor ... xor s_(w-1).
5. R_new_k has magnitude M2 for k = idx and M1 otherwise, and is negative
   exactly when S xor s_k = 1 (a zero magnitude with a negative sign is 0).
6. A_k becomes sat127(Q_k + R_new_k), and R_new_k is kept as R_old_k for the
   next iteration.

All checks of a layer read their APP values before any of the layer's
updates, which is always consistent because a column appears at most once in a
row.

Syndrome, early termination and the cap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A layer passes when, for every check, the xor of the hard decisions of its
  A_k (the values read in step 1, before the update) is 0 and no such A_k is
  exactly 0.
- A flip is a bit whose hard decision after step 6 differs from the hard
  decision of A_k before it.
- An iteration is clean when every layer passed and no bit flipped during it.
- Early termination is a per-frame flag (CTRL.ET_EN at the frame's header
  acceptance). With it set, the frame stops after its first clean iteration.
- After every iteration n (counting from 1) the frame stops when n reaches
  cap = min(max_iter, max(2, limit)), where max_iter comes from the MCS entry
  (1 to 8) and limit is the current iteration limit of the frame's stream
  (see Iteration governor).
- The status reports the iterations run, parity satisfied (exactly when the
  last iteration run was clean) and the governor-cut flag (set when the frame
  stopped after fewer than max_iter iterations and its last iteration was not
  clean).
- The decoded bits are the hard decisions of the final APP values.
- The flipped-bit count is the number of positions P to K - S - 1 whose
  decoded bit differs from the hard decision of the channel LLR (for a
  combined frame, the combined LLR) at that position.

An all-zero frame never passes a layer, so it runs to its cap with parity
satisfied clear.

Builds and ports
----------------

Three builds are shipped, each as its own top module with only its own
ports. Each instantiates ``btn_top`` with the build fixed.

================  ==========================================================
Top module        Build
================  ==========================================================
``btn_trx``       TRX: one receive stream (stream 0) on one 8Z-lane LLR port,
                  and the transmit stream (stream 1) on the encoder ports
``btn_rx2``       RX2: two receive streams on two 4Z-lane LLR ports
                  (port p carries stream p)
``btn_fh``        TRX with HARQ soft combining on the receive stream (see
                  HARQ combining)
================  ==========================================================

Parameters of every top:

=============  =======  =====================================================
Parameter      Default  Meaning
=============  =======  =====================================================
Z              64       Lifting size (64, 16 or 4)
NUM_CORES      8        Decoder cores
SLOTS          4        Frame slots per core (4, or 2 for proofs)
NUM_CODES      8        Codes per bank (8, or 2 for proofs)
ROB_DEPTH      72       Reorder buffer entries
=============  =======  =====================================================

Ports of ``btn_trx``:

======================  =====  ========  ======================================
Port                    Dir    Width     Function
======================  =====  ========  ======================================
i_clk                   in     1         Clock, 400 MHz
i_rst_n                 in     1         Synchronous reset, active low
i_llr_tvalid            in     1         LLR stream
o_llr_tready            out    1
i_llr_tdata             in     40Z       8Z LLRs of 5 bits
i_llr_tkeep             in     5Z        One bit per byte of TDATA
i_llr_tlast             in     1
i_llr_tuser             in     5         {stream, MCS entry}, first beat
o_out_tvalid            out    1         Egress stream
i_out_tready            in     1
o_out_tdata             out    16Z       Information bits
o_out_tkeep             out    2Z
o_out_tlast             out    1
o_out_tuser             out    24        Frame status, every beat
i_enc_tvalid            in     1         Encoder input, information bits
o_enc_tready            out    1
i_enc_tdata             in     16Z
i_enc_tkeep             in     2Z
i_enc_tlast             in     1
i_enc_tuser             in     5         {stream, MCS entry}, first beat
o_cw_tvalid             out    1         Encoder output, coded bits
i_cw_tready             in     1
o_cw_tdata              out    8Z
o_cw_tkeep              out    Z
o_cw_tlast              out    1
o_cw_tuser              out    6         {len_err, stream, MCS entry},
                                         every beat
i_psel                  in     1         APB4 slave
i_penable               in     1
i_pwrite                in     1
i_paddr                 in     16
i_pwdata                in     32
i_pstrb                 in     4
i_pprot                 in     3         Ignored
o_pready                out    1
o_prdata                out    32
o_pslverr               out    1
o_irq                   out    1         Level interrupt, active high
======================  =====  ========  ======================================

``btn_rx2`` has the same clock, reset, egress, APB and interrupt ports, no
encoder ports, and two LLR ports ``i_llr0_*`` and ``i_llr1_*`` with 4Z lanes
(TDATA 20Z bits, TKEEP 5Z/2 bits, TUSER 5 bits).

``btn_fh`` has the ports of ``btn_trx`` with two wider fields: ``i_llr_tuser``
is 10 bits (see LLR ingress) and ``o_out_tuser`` 32 bits (see Egress).

LLR ingress
-----------

LLR j of a beat sits in TDATA bits 5j + 4 to 5j. The LLRs of a frame fill the
beats in transmitted order (see Rate matching), so a frame of N LLRs on a port
of L lanes takes B = ceil(N / L) beats. TKEEP is all ones on every beat but the
last, and the last beat keeps its first ceil(5R / 8) bytes, where R = N - (B - 1)L.
TUSER is read on the first beat only: bit 4 is the stream and bits 3 to 0 the
MCS entry. In ``btn_fh`` TUSER has two more fields, read on the first beat too:

=======  ===========  ========================================================
Bits     Field        Meaning
=======  ===========  ========================================================
3:0      entry        MCS entry
4        stream       Must be 0
8:5      process      HARQ process (0 to 15)
9        retx         1 for a retransmission, 0 for new data
=======  ===========  ========================================================

Header lookup
~~~~~~~~~~~~~

The first beat of a frame is looked up in the stream's active MCS map. The
header is bad when the TUSER stream differs from the port's stream, the entry
is not valid, or the entry's code is not configured in the entry's bank. A
frame with a bad header is accepted at full rate and discarded up to and
including its TLAST. It takes no buffer slot and no bank reference. HDR_DROP
of the port's stream increments and IRQ_STATUS.HDR_ERR is set at the end of
the cycle that accepts the bad first beat. A bad header never produces an
egress frame.

TREADY comes from a flop and does not depend on TDATA, TUSER or TLAST in the
same cycle. A first beat therefore waits with TREADY low while no buffer slot
is free for the port's stream, whatever its header. The acceptance of a first
beat with a good header is the header acceptance. The frame takes a reference
on its bank in that cycle, and CTRL.ET_EN is sampled into the frame.

Length errors
~~~~~~~~~~~~~

The expected beat count and last TKEEP follow from the entry's S and P. A frame
has a length error when TLAST comes before beat B, when beat B has no TLAST, or
when any beat up to B has a TKEEP other than the expected one. A length error
is not a drop:

- An LLR is used only when it lies within the first N positions of the frame
  and every byte it touches is kept. Any other position is taken as 0.
- When TLAST comes early, the missing LLRs are 0.
- When TLAST is late, the beats after beat B are accepted and discarded up to
  TLAST.
- The frame is decoded and delivered with the len_err flag set. The stream's
  LEN_ERR increments and IRQ_STATUS.LEN_ERR is set once per frame, in a cycle
  between the acceptance of the beat that shows the error (or the ING_ABORT
  write) and the acceptance of the frame's last egress beat (for a frame on
  the encoder input, its last coded beat).

Every frame with a good header produces exactly one egress frame.

Each port also counts backpressure for the statistics: every cycle with
TVALID high and TREADY low is counted against the MCS entry of the frame
offered (TUSER of a first beat, or the entry of the frame in progress).

Abort
~~~~~

Writing 1 to ING_ABORT bit s closes the frame in progress on stream s at once,
as a length error (remaining LLRs 0). A frame being discarded for a bad header
simply ends. The port is then between frames, so beats that the source still
sends are taken as a new frame. With no frame in progress the write has no
effect. A first beat that is offered and not yet accepted is not a frame in
progress. While a frame is in progress or being discarded, the port holds
TREADY low in the cycle of the ING_ABORT write, so a beat offered in that
cycle belongs to the next frame.

Throughput
~~~~~~~~~~

Every frame is written to the buffer as five 8Z-LLR words at one word a cycle.
With a buffer slot free and the egress ready, the TRX port accepts a beat every
cycle, with no gap between frames, for frames of five or more beats. A shorter
frame holds TREADY low for the difference, because it is still written as five
words. Each RX2 port accepts a beat every cycle for full-length frames. The two
RX2 ports share one buffer write port, so shortened frames on both ports at
once can hold TREADY low.

Egress
------

Each delivered frame carries the K - S information bits, information bit
16Zb + i in TDATA bit i of beat b. TKEEP is all ones on every beat but the
last, which keeps its first ceil((K - S - 16Z(B' - 1)) / 8) bytes for B' beats.
Bytes not kept, and bits past the frame in the last kept byte, are
undefined. TLAST marks the last beat. TUSER carries the
status below on every beat of the frame, unchanged. TVALID, TDATA, TKEEP,
TLAST and TUSER hold until TREADY.

=========  ============  =====================================================
Bits       Field         Meaning
=========  ============  =====================================================
0          stream        Stream of the frame
4:1        entry         MCS entry of the frame
16:5       flips         Flipped-bit count
20:17      iterations    Iterations run (1 to 8)
21         parity_ok     The last iteration was clean
22         gov_cut       Stopped by the iteration limit below max_iter
23         len_err       Length error or abort at the ingress
27:24      process       HARQ process from the ingress TUSER (``btn_fh``)
28         combined      Decoded from combined LLRs (``btn_fh``)
29         miss          A retransmission that could not be combined
                         (``btn_fh``)
31:30      tx_count      Transmissions combined so far, 1 to 3, saturating
                         at 3 (``btn_fh``)
=========  ============  =====================================================

The ``btn_fh`` fields exist only in that build, where the egress TUSER is 32
bits wide.

Frames of a stream leave in the order of their header acceptance. In RX2 the
egress alternates between the streams at frame boundaries when both have a
frame ready. The order between streams is otherwise free.

Latency is counted from the cycle the last LLR of a frame is accepted to the
cycle its last egress beat is accepted. At rate 9/10, eight iterations and full
load with the egress always ready it is at most 400 cycles.

HARQ combining (btn_fh)
-----------------------

``btn_fh`` keeps 16 HARQ processes for the receive stream (stream 0). Each
process holds one codeword of 40Z LLRs at 5 bits and a small state: a valid
flag, the bank, code and shortening S of the frame it was stored from, and a
transmission count. The stored LLRs are in the codeword domain, after
saturation and insertion (+15 for shortened positions, 0 for punctured ones
and for LLRs missing from a length-error frame), so they are exactly what the
decoder took.

Decision
~~~~~~~~

Every frame with a good header is decided in its header acceptance cycle,
against the process named by its TUSER and the MCS entry looked up in that
cycle. The frame matches when the process is valid and was stored from a
frame of the same bank, code and S.

=================  ==========  ===========================  ==========================
Frame              Decision    Decoded and stored           State after
=================  ==========  ===========================  ==========================
retx 0             fresh       the frame's LLRs             valid, bank, code and S of
                                                            the frame, count 1
retx 1, match      combined    sat(stored + new), each LLR  count + 1, saturating at 3
                               to -15..+15
retx 1, no match   miss        the frame's LLRs             as for retx 0
=================  ==========  ===========================  ==========================

The egress status of the frame reports the decision: combined = 1 for a
combined frame, miss = 1 for a miss, and tx_count is the count after the
decision (1 for fresh and missed frames). A miss also sets
IRQ_STATUS.HARQ_MISS at the end of its header acceptance cycle.

Puncturing is not part of the identity. A punctured first transmission, whose
first 2Z positions are stored as 0, combines with an unpunctured
retransmission of the same bank, code and S, which gives incremental
redundancy over those columns. Decoding success does not release a process:
its LLRs stay until the next new-data frame of the process, a flush, a bank
open, an error or reset. A frame with a bad header is dropped before any of
this and changes no process.

Every frame of stream 0 is stored, including a combined one (the sum is
stored) and one with a length error. A frame is decoded with exactly the
LLRs stored for it, and a retransmission that arrives while an earlier frame
of the same process is still being written combines with that frame's LLRs.

Invalidation
~~~~~~~~~~~~

The following clear the valid flag of a process. They change no frame that
has already been decided, and such a frame is still stored:

- A length error (early TLAST, late TLAST or a wrong TKEEP) or an abort of a
  frame with a good header clears its own process at the end of the cycle in
  which the ingress finds it: the cycle that accepts the beat that shows the
  error, or the cycle of the ING_ABORT write. This is always before the next
  first beat of the port can be accepted, so a retransmission that follows at
  once misses. The frame is still decoded and delivered with len_err set.
- A HARQ_FLUSH write clears every process whose bit is 1, at the end of its
  access cycle (HARQ_FLUSH has no wait states).
- A CT_WSEL write that opens bank b clears every process stored with bank b,
  at the end of its completion cycle (the cycle with PREADY high), because the
  bank's codes may then be rewritten. A refused CT_WSEL write and a write of 2
  clear nothing.
- Reset clears every process. The stored LLRs are undefined after reset and
  are never read for a process that is not valid.

HARQ_VALID reads the valid flags.

Where requests meet
~~~~~~~~~~~~~~~~~~~

- A header acceptance in the cycle of a flush or a bank open is decided with
  the state before the flush or bank open, which is then applied. A frame
  accepted in any later cycle sees the cleared flag. So a retransmission
  accepted in the access cycle of a HARQ_FLUSH of its process combines, and
  the next retransmission of the process misses.
- A bank open matches against the state after the decision of the same cycle.
  A new-data frame accepted in the completion cycle of a CT_WSEL that opens
  bank b, whose entry names the other bank, keeps its process valid. (A
  frame whose entry names bank b cannot be accepted in that cycle, because
  CT_WSEL fails on an active bank.)
- A length error shown on the first beat itself (a first beat with TLAST):
  the frame is decided and its process is then cleared.
- A commit changes the active map, so a retransmission whose entry now names
  another bank, code or S misses. The process keeps the identity of its last
  stored frame.

Latency and rate
~~~~~~~~~~~~~~~~

Combining adds three cycles between the ingress and the LLR buffer. It takes a
word a cycle with no gap between frames, so the ingress rates and the TREADY
rules of LLR ingress hold unchanged.

Encoder (TRX)
-------------

The TRX build encodes the transmit stream (stream 1). The encoder input
carries the K - S information bits of a frame, information bit 16Zb + i in
TDATA bit i of beat b, B = ceil((K - S) / 16Z) beats, TKEEP all ones on every
beat but the last, which keeps its first ceil((K - S - 16Z(B - 1)) / 8) bytes.
Punctured information bits are part of the input. TUSER is read on the first
beat only: bit 4 is the stream and bits 3 to 0 the MCS entry.

The first beat is looked up in stream 1's active MCS map exactly as on an LLR
port (bank, code, S and punct are used, MAX_ITER is not). A bad header (stream
bit 0, entry not valid, or code not configured in the entry's bank) drops the
frame up to and including its TLAST, counts in HDR_DROP1 and sets
IRQ_STATUS.HDR_ERR1. A good header takes a reference on its bank at its
acceptance and releases it in the cycle after its last coded beat is
accepted.

The encoder computes the M parity columns of the codeword whose information
part is the input with zeros at the shortened positions K - S to K - 1. It
sends the transmitted positions, P to K - S - 1 and then K to 40Z - 1, as
N = 40Z - S - P coded bits, bit 8Zb + i of the sequence in TDATA bit i of
output beat b. TKEEP is all ones on every beat but the last, which keeps its
first ceil((N - 8Z(B' - 1)) / 8) bytes for B' = ceil(N / 8Z) beats. TLAST marks the
last beat, and TUSER carries {len_err, 1, entry} (bit 5 is len_err) on every
beat. Output data holds until TREADY, and output backpressure stalls the
encoder with no loss.

A frame has a length error under the same rules as an LLR frame: TLAST before
beat B, beat B without TLAST, or a TKEEP other than the expected one on any
beat up to B. Missing bits and bits of bytes not kept are encoded as 0, beats
after beat B are discarded up to TLAST, and the frame is encoded and sent with
len_err set. LEN_ERR1 counts it and IRQ_STATUS.LEN_ERR1 is set. Writing 1 to
ING_ABORT bit 1 closes the frame in progress in the same way.

TREADY of the encoder input comes from a flop, gated only by reset. With the
output ready the encoder sends one coded beat every cycle, with no gap
between frames, so a stream of frames moves at the rate of its coded output.
At rate 9/10 with no shortening that is five cycles a frame, the rate of the
decoder. The encoder reads its own copy of the code table, so encoding and
decoder loads never wait for each other.

Cores
-----

Each core has a load stage that holds one frame ahead of its slots, and a
result stage that holds one decoded frame until it is unloaded. A frame is
dispatched into the load stage of an unparked core whose stage is empty, and
it enters a slot of that core when a slot becomes free. Among the cores with
an empty stage, a core with a free slot is taken first. Otherwise the frame
goes to the core whose earliest possible stop is nearest, counted from each
running slot's own bound (4M times its cap, less the cycles it has run). Ties
go to the first core at or after the rotation point, which is core 0 after
reset and then the core after the one of the previous dispatch. Frames of a
stream enter the cores in the order of their header acceptance, and they may
finish in any order.
Finished frames are unloaded one a cycle at most, round robin over the cores,
and the beats of successive unloads follow back to back.

Setting CORE_PARK bit c stops new dispatches to core c. A frame already
loaded or on its way into the load stage still runs there, and every frame in
the core finishes and is delivered normally. CORE_STS shows the core parked
only when its park bit is set, its load stage, slots and result stage are
empty, and no load to it has been decided or is on the load bus. Clearing the
bit makes the core eligible again in the next dispatch decision. With every
core parked, frames wait in the buffer and the ports stop once it is full;
nothing is lost, and unparking resumes dispatch.

Dispatch between streams (RX2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In RX2 the dispatcher chooses between the oldest buffered frames of the two
streams by weighted round robin. Stream s has a weight W_s of 1 to 15
(DISP_WEIGHT). While both streams have a frame that can be dispatched, the
dispatcher takes W_0 frames of stream 0, then W_1 frames of stream 1, and so
on. A stream whose frame cannot be dispatched is passed over and loses the
rest of its turn, so the policy is work-conserving. The dispatch made in its
place starts a full turn of the other stream. A stream whose buffered frames
run out during its turn, for example because decisions come faster than its
port completes frames, can therefore get less than W_s / (W_0 + W_1) of the
dispatches, also of the decisions at which it has a frame. With both ports
loaded and the buffer full, a stream keeps frames buffered for its turns only
through its buffer reserve (below), because a stream with no complete frame
in the buffer at a decision is passed over.

Each stream also has a reserve of buffer slots, core units and reorder-buffer
entries (RSV_LBUF, RSV_CORE, RSV_ROB). Stream s may take a free unit of a
resource only while the free units exceed the unmet reserve of the other
stream o, which is max(0, R_o - U_o) while o has a frame waiting for that
resource and 0 otherwise. U_o is the number of units that o holds, and R_o
the reserve, except that a core reserve counts at most half of the slots of
unparked cores (rounded down), so parking can never leave both streams
blocked. A core has SLOTS + 1 core units, its slots and its load stage. A
stream holds a core unit from the dispatch of a frame into a load stage until
the frame leaves its slot for the result stage, so the free core units are
(SLOTS + 1) times the unparked cores less the units that their frames hold.
Units held in a parked core count for their stream but are not free. The
core reserve is checked when a frame is dispatched into a load stage. A
stream waits for a buffer slot while its port offers a first beat or has a
frame in progress, and for a core unit or an entry while it has a frame in
the buffer. The buffer reserve therefore also holds slots back for
the next frame of a port that is still receiving one, and only a port between
frames with TVALID low leaves its reserve to the other stream. In TRX the
weights and reserves have no effect.

Iteration governor
~~~~~~~~~~~~~~~~~~

Each stream has an iteration limit, and every core applies it to the frames
of that stream at each of their iteration boundaries, including frames that
are already in a core (see Syndrome, early termination and the cap). The
limit follows the stream's buffer occupancy (slots held, as in LBUF_OCC)
through four steps. Step i has a threshold T_i (GOV_THR) and a limit L_i
(GOV_LIM), and a threshold of 0 disables the step.

- Step i is entered in a cycle in which the occupancy is T_i or more and the
  stream's oldest buffered frame waits for the cores: a reorder-buffer entry
  is available to it under the reserves, no load is on its way to any core,
  and no unparked core that the stream may load under the core reserves has
  an empty load stage or a free slot. Waiting for a reorder-buffer entry, for
  the other stream's turn or for the load bus does not count, so egress
  backpressure never lowers the limit. A stream held back by the other
  stream's core reserve may load no core, so it waits for the cores.
- Step i is left in a cycle in which the occupancy is 0 or the occupancy
  plus H is below T_i, where H is the hysteresis GOV_LIM.HYST. An empty
  buffer therefore leaves every step, also one whose threshold is at or
  below H.
- The limit is the smallest L_i of the entered steps, or 8 with none entered.
  The cores use max(2, limit), so limits of 0 to 2 all act as 2.
- A change of occupancy reaches the limit seen by the cores within three
  cycles. GOV_STS shows the current limits.

The reset values of GOV_THR and GOV_LIM are chosen so that the rate 3/4 load
with early termination described in the README needs no firmware setting.

Statistics
----------

Counters are kept per stream and MCS entry (2 x 16 sets) and are 32 bits wide
and wrap. Each set has 13 counters:

=======  ===============  ==================================================
Index    Counter          Counts
=======  ===============  ==================================================
0        FRAMES           Frames delivered (TRX stream 1: frames encoded)
1        PARITY_FAIL      Delivered frames with parity_ok clear
2        CORRECTED        Sum of the flipped-bit counts of delivered frames
3        GOV_CUT          Delivered frames with gov_cut set
4        BACKPRESSURE     Input backpressure cycles (see LLR ingress)
5 to 12  ITER_1..ITER_8   Delivered frames that ran 1 to 8 iterations
=======  ===============  ==================================================

``btn_fh`` has three more counters for each entry of stream 0, counted at
delivery like the others:

=======  ===============  ==================================================
Index    Counter          Counts
=======  ===============  ==================================================
13       COMBINED         Delivered frames with combined set
14       COMBINED_FAIL    Delivered frames with combined set and parity_ok
                          clear
15       MISS             Delivered frames with miss set
=======  ===============  ==================================================

A missed frame is counted at its delivery, not at its decision, so every
counter of a frame falls in the same interval.

A delivered frame is counted, with the stream, entry and status on its TUSER,
in the cycle its last egress beat is accepted. An encoded frame of the TRX
transmit stream counts in FRAMES in the cycle its last coded beat is accepted,
and its PARITY_FAIL, CORRECTED, GOV_CUT and ITER counters stay 0. Its
BACKPRESSURE counts stalls on the encoder input. The backpressure cycles of a frame are added
in the cycle its last input beat is accepted (or its frame is closed by an
abort), so cycles of a frame that never ends are never counted. A stall in
the cycle in which an abort closes a frame counts against the next frame,
because a beat offered in that cycle is that frame's first beat. Frames
dropped for a bad header count backpressure too, against the TUSER entry
and the stream of the port, whatever the TUSER stream bit.
Reset clears every count.

Counting goes on in intervals. Writing 1 to STAT_SNAP ends the current
interval and starts the next in the cycle of the write (the cycle with PREADY
high). Every event counted in that cycle or before belongs to the ending
interval, and every later event to the next. The STAT registers read the
counts of the last completed interval, and they read 0 before the first
snapshot. Every STAT read after a STAT_SNAP write returns the interval that
the write ended, including a read in the very next transfer. A STAT read has
two wait states, or at most four when its first access cycle is less than four
cycles after the access cycle of the STAT_SNAP write.

The windowed mean iteration count is kept for each stream that has an egress
(stream 0 in TRX, both streams in RX2). Every delivered frame of the stream
adds its iterations to a sum (in ``btn_fh`` every such frame with combined
clear, because combined frames converge faster than the channel alone
allows, and a combined frame neither adds to the sum nor counts towards N), and after N = 2^WIN_CFG.LOG2N frames WIN_MEAN
takes MEAN = floor(256 x sum / N) (iterations with eight fraction bits), its
WINDOWS count increments, IRQ_STATUS.WIN of the stream is set, and the sum
and frame count restart from 0. A write to WIN_CFG restarts both windows
(sum and frame count) and keeps MEAN and WINDOWS. A frame delivered in the
cycle of the write still counts in the old window.

A window completes in the cycle after the one in which the last egress beat of
its last frame is accepted. MEAN, WINDOWS and IRQ_STATUS.WIN take their new
values at the end of that cycle, at every Z, in both builds and whatever the
other traffic. A read therefore returns the new window when its access cycle
is three or more cycles after that beat, and the interrupt output can rise two
cycles after it.

Register map
------------

APB4 with 32-bit data and 16-bit byte addresses. A write needs PSTRB = 0xF.
The code-table registers (CT_WSEL, COMMIT, COMMIT_STS, CODE, MCS_ACTIVE and
CT_DATA) and the STAT counters may add wait states, and the others answer
with none. PPROT is ignored. Reserved bits read 0 and must be written 0.

=========  ==============  ======  ==========================================
Address    Register        Access  Function
=========  ==============  ======  ==========================================
0x0000     ID              RO      Build and size
0x0004     CTRL            RW      Decoder control
0x0008     CT_WSEL         RW      Code-table bank open for writing
0x000C     COMMIT          RW      Commit request per stream
0x0010     COMMIT_STS      RO      Commit and bank state
0x0014     ING_ABORT       WO      Abort the frame in progress per stream
0x0018     IRQ_STATUS      W1C     Interrupt causes
0x001C     IRQ_ENABLE      RW      Interrupt enables
0x0020     HDR_DROP0       RO      Frames dropped for a bad header, stream 0
0x0024     HDR_DROP1       RO      Same, stream 1
0x0028     LEN_ERR0        RO      Frames with a length error, stream 0
0x002C     LEN_ERR1        RO      Same, stream 1
0x0030     CORE_PARK       RW      Park request per core
0x0034     CORE_STS        RO      Core state
0x0038     LBUF_OCC        RO      LLR buffer occupancy
0x003C     ROB_OCC         RO      Reorder buffer occupancy
0x0040     GOV_THR0        RW      Governor thresholds, stream 0
0x0044     GOV_THR1        RW      Same, stream 1
0x0048     GOV_LIM0        RW      Governor limits and hysteresis, stream 0
0x004C     GOV_LIM1        RW      Same, stream 1
0x0050     GOV_STS         RO      Current iteration limits
0x0054     DISP_WEIGHT     RW      Round-robin weights (RX2)
0x0058     RSV_LBUF        RW      Buffer slot reserves (RX2)
0x005C     RSV_CORE        RW      Core unit reserves (RX2)
0x0060     RSV_ROB         RW      Reorder-buffer entry reserves (RX2)
0x0064     STAT_SNAP       WO      Counter snapshot
0x0068     WIN_CFG         RW      Window length of the mean iteration count
0x006C     WIN_MEAN0       RO      Windowed mean iterations, stream 0
0x0070     WIN_MEAN1       RO      Same, stream 1
0x0074     VERSION         RO      Release of the block
0x0080     HARQ_FLUSH      WO      Invalidate HARQ processes (``btn_fh``)
0x0084     HARQ_VALID      RO      Valid HARQ processes (``btn_fh``)
0x0200     CODE[n]         RW      Code n of the open bank
0x0400     MCS_SHADOW      RW      Shadow MCS maps
0x0500     MCS_ACTIVE      RO      Active MCS maps
0x1000     STAT            RO      Statistics counters
0x8000     CT_DATA         RW      Shifts of the open bank
=========  ==============  ======  ==========================================

The last five registers are arrays. The address of an element is the base
address above plus the stride of each index times that index:

==============  =========  ======  =========
Register        Index      Stride  Count
==============  =========  ======  =========
CODE[n]         code n     16      NUM_CODES
MCS_SHADOW      stream s   64      2
MCS_SHADOW      entry e    4       16
MCS_ACTIVE      stream s   64      2
MCS_ACTIVE      entry e    4       16
STAT            stream s   1024    2
STAT            entry e    64      16
STAT            counter k  4       13 (16 for stream 0 in ``btn_fh``)
CT_DATA         code n     4096    NUM_CODES
CT_DATA         row r      256     10
CT_DATA         column c   4       40
==============  =========  ======  =========

A code takes three words, CODE[n] +0, +4 and +8. An unused word of the CODE
window (CODE[n] +12) is refused after the code table's wait states. Every
field of a register is listed below with its reset value. In a field with one
bit per stream or core, bit s belongs to stream s and bit c to core c. ID
reads the build and the parameters of the top, and VERSION the release (1.0
for this one).
A later release that adds a mode raises MINOR, and one that changes a
register or frame format of this release raises MAJOR.

==============  =======  ==========  =====  =================================
Register        Bits     Field       Reset  Meaning
==============  =======  ==========  =====  =================================
ID              7:0      MAGIC       0xB7   Identification
ID              11:8     BUILD       build  0 for TRX, 1 for RX2, 2 for
                                            ``btn_fh``
ID              19:12    Z           Z      Lifting size
ID              27:20    CORES       cores  NUM_CORES
ID              31:28    SLOTS       slots  SLOTS
VERSION         7:0      MINOR       0      Minor release
VERSION         15:8     MAJOR       1      Major release
CTRL            0        ET_EN       0      Early termination for frames
                                            accepted from now on
CT_WSEL         1:0      BANK        2      0 or 1 opens that bank, 2
                                            closes the open bank, reads the
                                            open bank or 2
COMMIT          1:0      STREAM      0      Write 1 to request a commit,
                                            reads the pending bits
COMMIT_STS      1:0      PENDING     0      Commit pending per stream
COMMIT_STS      5:4      OPEN        0      Bank open
COMMIT_STS      9:8      ACTIVE      0      Bank active
COMMIT_STS      13:12    REFERENCED  0      Bank referenced by a frame in
                                            flight
ING_ABORT       1:0      STREAM      0      Write 1 to abort, reads 0
IRQ_STATUS      1:0      HDR_ERR     0      Bad header per stream
IRQ_STATUS      3:2      LEN_ERR     0      Length error per stream
IRQ_STATUS      5:4      COMMIT      0      Commit landed per stream
IRQ_STATUS      7:6      WIN         0      Mean window completed per
                                            stream
IRQ_STATUS      8        HARQ_MISS   0      A retransmission missed
                                            (``btn_fh``)
IRQ_ENABLE      8:0      ENABLE      0      Enable per cause, bits as in
                                            IRQ_STATUS (bit 8 in
                                            ``btn_fh`` only)
HDR_DROP0/1     31:0     COUNT       0      Wraps at 2^32
LEN_ERR0/1      31:0     COUNT       0      Wraps at 2^32
CORE_PARK       N-1:0    PARK        0      Stops new dispatches to the
                                            core (N = NUM_CORES)
CORE_STS        7:0      PARKED      0      Park bit set and not BUSY
CORE_STS        23:16    BUSY        0      A frame in the load stage, a
                                            slot or the result stage, an
                                            unload running, or a load
                                            decided or on the load bus
LBUF_OCC        4:0      STREAM0     0      Slots held by stream 0
LBUF_OCC        12:8     STREAM1     0      Slots held by stream 1
LBUF_OCC        20:16    PEAK        0      Peak of all slots held since
                                            reset
ROB_OCC         7:0      USED        0      Entries in use
ROB_OCC         23:16    PEAK        0      Peak since reset
GOV_THR0/1      4:0      T_0         9      Threshold of step 0 (0 to 16)
GOV_THR0/1      12:8     T_1         11     Threshold of step 1
GOV_THR0/1      20:16    T_2         13     Threshold of step 2
GOV_THR0/1      28:24    T_3         15     Threshold of step 3
GOV_LIM0/1      3:0      L_0         6      Limit of step 0 (0 to 8)
GOV_LIM0/1      7:4      L_1         4      Limit of step 1
GOV_LIM0/1      11:8     L_2         3      Limit of step 2
GOV_LIM0/1      15:12    L_3         2      Limit of step 3
GOV_LIM0/1      19:16    HYST        2      Hysteresis H in slots
GOV_STS         3:0      LIMIT0      8      Limit of stream 0
GOV_STS         11:8     LIMIT1      8      Limit of stream 1
DISP_WEIGHT     3:0      W_0         1      Weight of stream 0 (1 to 15)
DISP_WEIGHT     11:8     W_1         1      Weight of stream 1 (1 to 15)
RSV_LBUF        4:0      STREAM0     4      Buffer slot reserve of stream 0
                                            (0 to 8)
RSV_LBUF        12:8     STREAM1     4      Same, stream 1
RSV_CORE        5:0      STREAM0     8      Core unit reserve of stream 0
                                            (0 to NUM_CORES x SLOTS / 2)
RSV_CORE        13:8     STREAM1     8      Same, stream 1
RSV_ROB         6:0      STREAM0     16     Entry reserve of stream 0 (0
                                            to ROB_DEPTH / 2)
RSV_ROB         14:8     STREAM1     16     Same, stream 1
STAT_SNAP       0        TAKE        0      Write 1 to take a snapshot,
                                            reads 0
WIN_CFG         3:0      LOG2N0      6      LOG2N of stream 0 (0 to 12)
WIN_CFG         11:8     LOG2N1      6      LOG2N of stream 1 (0 to 12)
WIN_MEAN0/1     11:0     MEAN        0      Mean of the last completed
                                            window
WIN_MEAN0/1     31:16    WINDOWS     0      Windows completed, wraps at
                                            2^16
STAT            31:0     COUNT       0      Count of the last completed
                                            interval
HARQ_FLUSH      15:0     PROCESS     0      Write 1 to invalidate process
                                            p (bit p), reads 0
HARQ_VALID      15:0     VALID       0      Valid flag of process p (bit p)
CODE[n] +0      3:0      ROWS        0      Row count M (4 to 10)
CODE[n] +0      5:4      OFFSET      0      Min-sum offset
CODE[n] +0      31       VALID       0      Read only, a write ignores it
CODE[n] +4      31:0     ORDER_LO    0      Layers 0 to 7, 4 bits each,
                                            layer 0 in bits 3:0
CODE[n] +8      7:0      ORDER_HI    0      Layers 8 and 9
MCS_*           0        VALID       0      Entry valid
MCS_*           1        BANK        0      Code-table bank
MCS_*           4:2      CODE        0      Code in the bank
MCS_*           5        PUNCT       0      Puncturing
MCS_*           9:6      MAX_ITER    0      Iteration cap (1 to 8)
MCS_*           20:10    SHORTEN     0      S in bits
CT_DATA         6:0      SHIFT       --     Shift, or 0x7F for no block
==============  =======  ==========  =====  =================================

MCS_* stands for both MCS_SHADOW and MCS_ACTIVE, and a register name ending
in 0/1 for the registers of both streams. HARQ_FLUSH, HARQ_VALID, IRQ bit 8
and STAT counters 13 to 15 exist in ``btn_fh`` only. In ``btn_trx`` and
``btn_rx2`` their addresses are not in the map and IRQ bit 8 is reserved. CT_DATA has no reset value, because
the code-table RAM is not reset.

The interrupt output is high while any bit of IRQ_STATUS and IRQ_ENABLE is
set in both.

Code table
----------

The code table has two banks of NUM_CODES codes. At most one bank is open for
writing. A bank is active while a valid entry of an active map, or of a shadow
map whose commit is pending, names it. A bank is referenced while a frame that
took it at header acceptance has not yet been written to the reorder buffer.
The reference is released two cycles after the frame's last unload beat is
written. An encoder frame holds its bank until the cycle after its last coded
beat is accepted.
The data path reads only banks that are not open, and firmware writes only the
open bank, so a code never changes under a frame.

Firmware loads a code in this order: open the bank with CT_WSEL, write
CODE[n] +0 (ROWS and OFFSET), optionally the layer order, then one CT_DATA
write per block. Writing ROWS marks the code valid, clears every block of its
rows and sets the layer order to 0, 1, ..., M - 1. Every block must then be
written. A code is configured from its ROWS write until reset.

CT_DATA reads return the shift of a block, or 0x7F where there is none.

PSLVERR
~~~~~~~

A transfer with PSLVERR changes no state. PSLVERR is returned for:

- an address that is not in the map, or not word aligned
- a write with PSTRB other than 0xF, a write to a read-only register, a
  nonzero reserved bit
- CT_WSEL of 3, or of a bank that is active or referenced
- a CODE or CT_DATA access with no bank open, or to code NUM_CODES or above
- a CODE +0 write with ROWS outside 4 to 10
- a layer-order write before ROWS, or with a layer below ROWS naming a row of
  ROWS or above (nibbles of layers at or above ROWS are ignored and read 0)
- a CT_DATA access to a row at or above ROWS, a column above 39, or a code
  without ROWS
- a CT_DATA write of a shift of Z or more other than 0x7F, of a 33rd block in
  the row, or of a block in parity column j outside rows j and j + 1
- an MCS_SHADOW write while the stream's commit is pending
- an MCS_SHADOW write with VALID set and SHORTEN not a multiple of 8 or above
  16Z, MAX_ITER 0 or above 8, or CODE of NUM_CODES or above (writing 0 clears
  an entry, and a write with VALID clear is stored as written)
- a GOV_THR write with a threshold above 16, a GOV_LIM write with a limit
  above 8
- a DISP_WEIGHT write with a weight of 0, an RSV_LBUF, RSV_CORE or RSV_ROB
  write with a reserve above its range
- a WIN_CFG write with LOG2N above 12

MCS maps and commits
~~~~~~~~~~~~~~~~~~~~

Each stream has an active map, which the ingress uses, and a shadow map, which
firmware writes. Writing 1 to COMMIT bit s makes stream s pending. If the
shadow map then names the open bank in a valid entry, the bank closes in the
same cycle. A pending commit lands, copying the shadow map into the active map
and setting IRQ_STATUS.COMMIT, in the first cycle after the COMMIT write in
which either

- the stream's port is between frames and its TVALID is low, or
- the stream's port accepts a TLAST (of any frame, including a dropped one), or
  an abort closes its frame.

A first beat offered with TVALID counts as the start of its frame, so a frame
waiting for a buffer slot keeps the map it was offered under. A frame whose
first beat is accepted after the landing cycle uses the new map. The port of
the TRX transmit stream (stream 1) is the encoder input, under the same
rules.

A pending commit therefore lands in the cycle of its stream's next frame
boundary and never later. With the source sending full-length frames back to
back, a frame time is 5 cycles on the TRX LLR port and the encoder input
(at rate 9/10), and 10 cycles on an RX2 port, so a commit requested during a
frame lands within that frame time.

A COMMIT write while the stream is pending has no further effect, except in
the cycle in which the commit lands, where it makes the stream pending again.
The commit then lands a second time, with the same shadow map.

Where requests meet
~~~~~~~~~~~~~~~~~~~

- COMMIT and a first beat in the same cycle: the beat was offered, so the
  frame uses the old map and the commit lands at its TLAST.
- CT_WSEL and a header acceptance in the same cycle: they never involve the
  same bank, because a header takes only an active bank and CT_WSEL fails on
  one.
- CT_WSEL and the last reference release of a bank, or the landing of a
  commit after which no map names the bank, in its completion cycle: CT_WSEL
  sees the state before and fails.
- An MCS_SHADOW write fails when the stream's commit is still pending in the
  cycle before its completion cycle, including when it lands in that cycle.
  Firmware polls COMMIT_STS or waits for IRQ_STATUS.COMMIT.
- CORE_PARK set while a load to that core is under way, or in the cycle
  after the decision for it: the load completes and the frame runs in that
  core. No load is decided for the core after the write, and CORE_STS shows
  it busy until the frame has been unloaded.
- An IRQ_STATUS cause that arrives in the cycle of its W1C write stays set.
- A STAT_SNAP write and a counted event in the same cycle: the event belongs
  to the interval that the write ends.
- A read of WIN_MEAN in the cycle a window completes returns the previous
  window's value, as every read returns the value of the cycle before its
  access cycle.
- A GOV_THR or GOV_LIM write is applied from the cycle after its access
  cycle, with the rules of entering and leaving steps applied to the new
  values, and the resulting limit shows in GOV_STS and reaches the cores one
  cycle later.
- CORE_PARK cleared and set again before the core drains: the core stays
  busy and is reported parked once it is empty as CORE_STS.BUSY defines.
- A register write takes effect at the end of the cycle in which PREADY is
  high. A read returns the value of the cycle before that one. PRDATA is 0
  when PSLVERR is set.

Reset
-----

There is one clock and one synchronous active-low reset. Reset drops every
frame in flight, closes the open bank, clears every pending commit, map, code
valid flag, reference count, counter and interrupt cause, and returns every
control state to idle. While reset is asserted o_llr_tready, o_enc_tready,
o_out_tvalid, o_cw_tvalid and o_pready are low. In the first cycle after reset
the block accepts an APB access, an LLR beat and an encoder beat. An APB
transfer whose setup phase falls in the last reset cycle has its first access
cycle in the first cycle after reset and completes after the register's usual
wait states (none outside the code-table and STAT registers). A transfer
whose access phase is under way when reset is asserted is dropped and has no
effect. Reset may last a single cycle. Reset restores the reset values of
every register, including the governor, dispatch and window settings, and
ends the current statistics interval without a snapshot (every count reads
0). Code-table RAM contents are undefined after reset and are never read
before they are written. In ``btn_fh`` reset clears every HARQ process (see
HARQ combining), and the first frame of a process after reset is decided
against the cleared state.
