Reference model
===============

The reference model is the NumPy package ``btn_model`` in ``dv/model``. It
holds the code family, a bit-exact model of the decoder and the encoder, a
floating-point layered sum-product decoder and a BPSK/AWGN channel. It is
written from the decoding and rate-matching rules of the interface
specification, and every expected value in the testbenches comes from it.
Testbenches import it with ``dv/model`` on ``PYTHONPATH``. It needs NumPy and
galois 0.4, and the self-tests need pytest.

Code family
-----------

``dv/tests/cases/codes/gen_codes.py`` writes one text file per code and
lifting, named ``<family>_<rate>_z<Z>.txt``. The files are committed with the
script, and running it again on its fixed seeds gives the same files.

We draw the shifts for Z = 64, column by column, and reject every shift that
would close a 4-cycle at that lifting. The staircase blocks have shift 0. The
Z = 16 and Z = 4 tables keep every block of the Z = 64 code and take each
shift mod Z, with the same layer order and offset. The reduced codes can
therefore have 4-cycles. They serve layout and proofs, not error rates.

=========  ====  ====  ============================  ===========  ======  ====================
Code       Rate  Rows  Info column weights           Row weights  Offset  Layer order
=========  ====  ====  ============================  ===========  ======  ====================
a_34       3/4   10    7 (x2), 4 (x10), 3 (x18)      12 to 13     1       7 5 1 0 6 8 9 3 2 4
a_45       4/5   8     6 (x2), 4 (x8), 3 (x22)       15 to 16     1       4 3 7 0 2 6 5 1
a_78       7/8   5     4 (x10), 3 (x25)              24 to 25     1       0 1 2 3 4
a_910      9/10  4     4 (x4), 3 (x32)               29 to 30     1       0 1 2 3
b_34       3/4   10    7 (x2), 4 (x10), 3 (x18)      12 to 13     1       5 9 4 1 8 7 0 2 3 6
b_45       4/5   8     6 (x2), 4 (x8), 3 (x22)       15 to 16     1       5 4 7 6 1 3 0 2
b_78       7/8   5     4 (x10), 3 (x25)              24 to 25     2       3 4 2 0 1
b_910      9/10  4     4 (x4), 3 (x32)               29 to 30     2       3 2 0 1
w3_910     9/10  4     3 (x36)                       32 32 26 25  1       3 1 0 2
sparse_34  3/4   10    9 (x2), 6 (x14), 5 (x14)      12 to 23     1       7 4 3 9 1 0 6 5 2 8
=========  ====  ====  ============================  ===========  ======  ====================

- Family a is the main family. Family b has the same column weights but its
  own rows, shifts and layer orders, and offset 2 at rates 7/8 and 9/10, so a
  frame decoded with the wrong bank fails.
- Columns 0 and 1 carry the highest weight because puncturing removes them.
  Column 1 covers every row that column 0 misses. A check that holds both
  punctured bits sends each of them a zero message, so without such rows a
  punctured frame never recovers them.
- ``w3_910`` has every information column at weight 3 and rows 0 and 1 at
  exactly 32 blocks.
- ``sparse_34`` has rows 0, 4 and 9 at 12 blocks and the others at 22 or 23.
  Row 9 ends in column 39 with only 12 blocks.

Note that block k of a row of w blocks lies in columns k to k + 40 - w, so
only a row of 32 blocks keeps it within column k + 8. In family a the last
block of a row lies up to 10 columns past its index at rate 9/10 and up to 27
at rate 3/4. Row 9 of ``sparse_34`` reaches 28.

A code file reads as follows.

- Line 1 is a comment that names ``gen_codes.py`` and the seed.
- Line 2 is ``z <Z> rows <M> offset <o>``.
- Line 3 is ``order`` followed by the M row numbers in layer order.
- Then come M lines of 40 integers, the shift of each block or -1 for an
  absent block (0x7F in the code table).

Programming interface
---------------------

================================================  ==========================================
Call                                              Result
================================================  ==========================================
``codes.load_code(family, rate, z)``              ``Code`` from the committed files, rate
                                                  given as ``"34"``, ``"45"``, ``"78"`` or
                                                  ``"910"``
``codes.load(path)``                              ``Code`` from one file
``Code``                                          ``z``, ``rows``, ``shifts`` (rows x 40,
                                                  -1 for none), ``order``, ``offset``,
                                                  ``k``, ``n``, ``blocks(row)``,
                                                  ``expand_h()``, ``with_offset(o)``
``fixed.tx_positions(code, shorten, punct)``      frame positions of the N transmitted
                                                  LLRs in transmitted order
``fixed.insert(code, tx_llrs, shorten, punct)``   40Z frame LLRs, ``pad=True`` applies the
                                                  length-error rule
``fixed.decode(code, frame, max_iter, ...)``      ``DecodeResult``, the further arguments
                                                  being ``early_term``, ``shorten``,
                                                  ``punct`` and ``limit``
``fixed.decode_batch(code, frames, ...)``         iterations, parity flags and hard
                                                  decisions of a batch
``fixed.encode(code, info, shorten, punct)``      N transmitted bits and the 40Z codeword
``fixed.encode_batch(code, info)``                codewords of full K-bit words
``fixed.layer_update(app, r_old, gather, o)``     one layer of one batch, in place
``floating.decode_batch(code, llrs, ...)``        hard decisions and iterations
``channel.frames(code, count, ebn0, seed)``       codewords, float LLRs, 5-bit LLRs
``gf2.check_codeword(code, word)``                True when H times the word is zero
================================================  ==========================================

``DecodeResult`` carries ``bits`` (the K information hard decisions),
``delivered`` (bits 0 to K - S - 1, as the egress carries them),
``iterations``, ``parity_ok``, ``flips``, ``gov_cut``, ``word`` (all 40Z hard
decisions) and ``history``. The history has one record per iteration run with
``info``, ``clean``, ``flips``, ``word``, ``passed`` and ``flipped``, all as
they would be had the frame stopped there. ``stop_at(n)`` turns record n into
the full expected status, governor-cut flag included.

- ``limit`` is an int or a list. Entry n - 1 of the list is the limit seen at
  the boundary after iteration n, and the last entry holds after the list
  ends. With no limit the stream limit is 8.
- A testbench that cannot predict the governor runs the model with the
  frame's own ``max_iter`` and compares the RTL result with ``stop_at(n)`` for
  the iteration count n that the RTL reports.
- ``decode`` and ``encode`` check every parity-satisfied word and every
  codeword against the expanded H with galois, and raise on a mismatch.
- ``frame`` must hold 5-bit values. -16 is taken as -15, as the ingress does.

The decoder runs each layer as NumPy gathers over all Z checks and all frames
of a batch at once. One rate 9/10 frame at Z = 64 with eight iterations
decodes in about 6 ms.

Channel
-------

Bit 0 is sent as +1 and bit 1 as -1 with noise variance
sigma^2 = 1 / (2 R Eb/N0) per sample, where R = K / 40Z. The floating decoder
takes LLR = 2y / sigma^2. The fixed-point model takes
round(clip(2.0 x LLR, -15, 15)), rounded to the nearest integer with ties to
even, so one LLR step is 0.5 in natural-log units. Codewords are random, drawn
on the seed of the call, because the hard decision of an APP of 0 is bit 0 and
the all-zero codeword would flatter the fixed-point model.

Accuracy
--------

``make model`` runs ``python3 -m btn_model.accuracy`` outside CI on eight
worker processes. For rates 3/4 and 9/10 of family a at Z = 64 it places a
0.1 dB grid with a 400-frame scan, then decodes 5,000 frames a point with both
decoders on the same noise, eight iterations and early termination. Each
decoder's Eb/N0 at FER 1e-2 is interpolated in log FER between the two grid
points around it.

Two runs gave the figures below, with LLR scale 2.0 and each code's own
offset of 1. A run takes three to six minutes on eight processes.

====  ======================  ===================  ========  ========  ======
Rate  Fixed-point Eb/N0 (dB)  Floating Eb/N0 (dB)  Gap (dB)  Limit     Result
====  ======================  ===================  ========  ========  ======
3/4   2.98                    2.94                 0.05      0.3       PASS
9/10  4.48                    4.40                 0.08      0.3       PASS
====  ======================  ===================  ========  ========  ======

The gap is taken before the crossing points are rounded, so it can differ from
the difference of the table entries by 0.01 dB. At FER 1e-2 the fixed-point
model averages about 5.6 iterations at rate 3/4 and 3.8 at rate 9/10.

For load tests with early termination, ``a_34`` at Z = 64 averages 3.52
iterations at Eb/N0 = 3.9 dB and 3.40 at 4.0 dB in the fixed-point model,
over 2,000 frames each with no frame error.

HARQ combining
--------------

``harq.HarqState(z)`` models the 16 HARQ processes of the receive stream in
btn_fh. Each process holds a valid flag, the identity of its last frame (bank,
code and shortening of the MCS entry), a transmission count and the 40Z stored
LLRs. The stored LLRs are in the codeword domain, exactly as ``fixed.insert``
builds them, with +15 at shortened positions and 0 at punctured ones. After
construction or ``reset()`` every process is invalid.

``decide(process, retx, bank, code, shorten, llrs)`` makes the decision at
header acceptance and returns a ``Status`` and the LLRs that the decoder gets.
These LLRs are also what the process stores.

================================================  =========  =================  ================
Frame                                             Decision   Decoder LLRs       Count after
================================================  =========  =================  ================
retx 0                                            fresh      new                1
retx 1, process valid, same bank, code, shorten   combined   sat(stored + new)  count + 1, max 3
retx 1, otherwise                                 miss       new                1
================================================  =========  =================  ================

``combine(stored, new)`` adds element-wise and saturates to -15..+15.
Puncturing is not part of the identity, so a punctured first transmission
combined with an unpunctured retransmission gains the 2Z punctured positions
(incremental redundancy). A miss takes the process over with its own identity.

The valid flag is cleared by ``drop(process)`` (length error or abort),
``flush(mask)`` (HARQ_FLUSH), ``open_bank(bank)`` (every process whose stored
bank is the opened one) and ``reset()``. Within one cycle the caller decides a
frame first and applies a drop, flush or bank open after it, so the bank match
uses the bank that the decision left. ``valid_mask()`` gives HARQ_VALID.

``Status.word()`` packs the egress TUSER bits 31:24.

====  =============================
Bits  Field
====  =============================
3:0   process
4     combined
5     miss
7:6   transmission count, 1 to 3
====  =============================

``stats.Statistics.deliver_status(status, harq)`` takes this word as an
optional second argument. For stream 0 it counts COMBINED (13), COMBINED_FAIL
(14, combined with parity_ok clear) and MISS (15), and it keeps combined frames
out of the windowed mean (``Window.deliver`` takes the same argument). The
iteration histogram and the other counters count every frame. ``COUNTERS``
stays 13, and a call without the word counts as in btn_trx.

Chase combining gain
~~~~~~~~~~~~~~~~~~~~

``make model`` also runs ``python3 -m btn_model.chase``. For rates 3/4 and
9/10 of family a at Z = 64, we send every frame twice through independent AWGN
at the same Eb/N0, quantize each copy to 5-bit LLRs as in the channel model
and combine the two with ``harq.combine``. The fixed-point decoder runs eight
iterations with early termination on the first copy alone and on the combined
frame, so both curves share the noise of the first copy. Eb/N0 is counted per
transmission. A 400-frame scan from -3 dB to 6 dB places each curve's 0.1 dB
grid, and the FER 1e-2 crossings are interpolated with the helpers of the
accuracy run. The gain is the difference of the two crossings.

One run on one process (``--workers 1``) with 5,000 frames a point took
430 s and gave the figures below. They are reported, not checked against a
limit.

====  =====================  =====================  =========
Rate  One copy Eb/N0 (dB)    Two copies Eb/N0 (dB)  Gain (dB)
====  =====================  =====================  =========
3/4   2.98                   -0.01                  2.99
9/10  4.48                   1.47                   3.01
====  =====================  =====================  =========

Self-tests
----------

``PYTHONPATH=dv/model python3 -m pytest dv/model/tests`` runs the 224 tests
in under half a minute.

=====================  ==========================================================
File                   Checks
=====================  ==========================================================
test_codes.py          file rules, staircase, no 4-cycle at Z = 64, mod-Z tables,
                       family b, w3 and sparse properties, regeneration
test_encode.py         every encoder output is a codeword (galois and NumPy), for
                       every code, lifting, shortening and puncturing
test_decode.py         a layer update at Z = 4 worked by hand, agreement with a
                       check-by-check decoder, noiseless frames, erasure and
                       saturated random frames to the cap, the cap and governor
                       cut under a moving limit, the flipped-bit range, batch
                       against single decodes, decode time
test_rate_matching.py  transmitted positions at Z = 4, inserted values, length
                       rule, bad shortening
test_channel.py        quantization, fixed seeds, noise level, both decoders on
                       AWGN frames
test_stats.py          status fields, snapshot intervals, counter wrap, windowed
                       mean, HARQ counters and the window without combined frames
test_harq.py           status word, every decision row, every miss cause, count
                       saturation, same-cycle order, saturation at both ends,
                       incremental redundancy decoded at Z = 64
=====================  ==========================================================
