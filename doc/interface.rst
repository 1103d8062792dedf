Brienz-AE interface specification
=================================

Brienz-AE takes one 64-channel calorimeter frame every four cycles, calibrates it,
encodes it to 16 six-bit latents with a convolution and a dense layer, scores the
latents against a programmed mean and sends the result on the trigger link exactly
32 cycles after the frame's last input word. A decoder can rebuild the activation
grid from the latents, and the reconstruction error can set the anomaly bits in place
of the distance score or together with it. Every frame is also stored in a
256-slot latency buffer, and frames named by an accept command are read out on the
readout link. Parameters are loaded over I2C into a golden SRAM and copied by a
scrubber into parity-protected flops beside the arithmetic.

This document specifies everything seen at the ports and registers. Internal
structure is described only where it fixes an observable rule.

Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni``, ``scl_i`` and ``sda_i``.

================  ===  =====  =====================================================
Port              Dir  Width  Function
================  ===  =====  =====================================================
``clk_i``         in   1      core clock, 64 MHz
``rst_ni``        in   1      asynchronous reset, active low
``fe_valid_i``    in   1      front-end word valid
``fe_first_i``    in   1      word 0 of a frame
``fe_data_i``     in   192    16 samples of 12 bits, see `Input frames`_
``fc_valid_i``    in   1      fast-command byte valid
``fc_data_i``     in   8      fast-command codeword
``cal_pulse_o``   out  1      calibration pulse to the analog front end
``scl_i``         in   1      I2C clock, asynchronous
``sda_i``         in   1      I2C data, asynchronous
``sda_oe_o``      out  1      pulls SDA low when high
``i2c_addr_i``    in   3      strapped low bits of the I2C address
``trig_valid_o``  out  1      trigger word valid
``trig_first_o``  out  1      word 0 of a trigger frame
``trig_data_o``   out  32     trigger link word
``ro_valid_o``    out  1      readout word valid
``ro_ready_i``    in   1      readout word accepted
``ro_first_o``    out  1      first word of a record
``ro_last_o``     out  1      last word of a record
``ro_data_o``     out  32     readout link word
================  ===  =====  =====================================================

Every output is driven from a flop or from the voter of a triplicated flop.
``i2c_addr_i`` must be static while the block is out of reset.

Slot grid
---------

Input frames
~~~~~~~~~~~~

A frame is four words on consecutive cycles. Word q (q = 0 to 3) carries grid rows
2q and 2q+1, that is channels 16q to 16q+15. Sample j of word q (channel 16q+j) is
on ``fe_data_i[12j+11:12j]`` as an unsigned 12-bit value. Channel c sits at grid
row c div 8 and column c mod 8, with row 0 at the top and column 0 at the left.

Lock
~~~~

After reset the block waits for the first cycle with ``fe_valid_i`` and
``fe_first_i`` both high. That cycle is phase 0 of slot 0, and from then on the
phase advances by one every cycle, modulo 4, whatever the inputs do. The grid never
realigns except through a hard reset or a grid recovery (`Grid recovery`_). Word q of a frame is expected in phase q.
Before lock no slot exists: nothing is written to the latency buffer, the trigger
link is idle and fast commands are discarded.

Slots are numbered from 0 at lock. Slot s occupies the four cycles starting at
cycle 4s after the lock cycle.

A slot carries a frame when ``fe_valid_i`` is high in all four of its cycles,
``fe_first_i`` is high in phase 0 and low in phases 1 to 3. Any other slot after
lock is a framing error. It is counted, its trigger frame is an idle frame, and its
latency-buffer row is written with the empty flag set. ``fe_first_i`` and
``fe_data_i`` are ignored in cycles with ``fe_valid_i`` low.

Latency
~~~~~~~

Cycle 0 of a slot is the cycle in which its word 3 is on ``fe_data_i`` (phase 3).
Word 0 of the slot's trigger frame is on ``trig_data_o`` in cycle 32, and words 1
to 3 follow in cycles 33 to 35. This holds for every slot after lock, with a frame
or without, under every register setting, scrub, load and upset. The pipeline is
divided as follows.

======================================================================  ======
Stage                                                                   Cycles
======================================================================  ======
capture: input register, pedestal, gain, saturation and threshold,      5
scale and activation, hold, dead-channel mask
convolution of row 3: products, adder tree and bias, ReLU and           3
requantization
dense layer, row 3: products, two adder-tree stages, accumulation,      5
bias and rounding
scorer: difference, square, weighting, sum, compare                     5
alignment delay, after the scorer                                       12
framer: assembly and CRC-8, output register                             2
total                                                                   32
======================================================================  ======

The decoder runs beside the scorer and the alignment delay and adds no cycle. Its
stages, with row i of the decoder's dense layer taken in cycle 14+i, are:

======================================================================  ==========
Decoder stage                                                           Cycles
======================================================================  ==========
latents registered at the decoder input                                 13
dense layer, row i: products, two adder-tree stages with bias, ReLU     14+i to
and requantization                                                      17+i
transposed convolution, the output rows completed by row i: products,   18+i to
sums with the carried partial sums and bias, ReLU and requantization    20+i
error: differences and squares of the completed rows, row sums,         21 to 26
accumulation over the slot
comparison with RTHR[0] and RTHR[1]                                     27
anomaly bits formed from both scores                                    28 and 29
======================================================================  ==========

The framer takes the anomaly bits in cycle 30 as before, so the latency is the same
in every ANOMALY_MODE.

``trig_valid_o`` rises in cycle 32 of slot 0 and stays high until the next hard
reset or grid recovery (`Grid recovery`_). ``trig_first_o`` is high with word 0 of every frame.

Fast commands
-------------

Codes
~~~~~

A fast command is a 4-bit code sent as an 8-bit extended Hamming codeword.

====  =======================  ==========================================================
Code  Command                  Action at the slot it acts on
====  =======================  ==========================================================
0     idle                     none
1     accept                   reads out the slot L slots earlier, see `Accept readout`_
2     crossing-counter reset   the slot gets crossing number 0
3     period reset             the slot gets period number 0
4     link reset               trigger-link training starts with the slot's frame
5     calibration pulse        ``cal_pulse_o`` high for one cycle, in phase 1 of the slot
6     counter snapshot         the slot's crossing and period numbers are latched into
                               SNAP_CROSSING and SNAP_PERIOD
7-15  unassigned               counted and ignored
====  =======================  ==========================================================

Encoding
~~~~~~~~

With code bits d3 to d0, the codeword bits are

* b1 = d0 ^ d1 ^ d3
* b2 = d0 ^ d2 ^ d3
* b3 = d0
* b4 = d1 ^ d2 ^ d3
* b5 = d1
* b6 = d2
* b7 = d3
* b0 = b1 ^ b2 ^ ... ^ b7, so that the whole byte has even parity.

Bits b1 to b7 are a Hamming(7,4) codeword with bit bi at Hamming position i, and b0
is the overall parity. Idle is 8'h00.

Decoding: the syndrome is S = 4(b4^b5^b6^b7) + 2(b2^b3^b6^b7) + (b1^b3^b5^b7) and
P is the parity of all eight bits. With P = 0 and S = 0 the byte is good. With
P = 1 it holds a single error at bit S (bit b0 when S = 0), which is corrected and
counted in FC_CORRECTED. With P = 0 and S not 0 it holds a double error, is counted
in FC_UNCORRECTABLE and discarded.

Timing
~~~~~~

``fc_valid_i`` may be high in any phase. A byte received in any cycle of slot s
acts at slot s+1. When more than one byte arrives in one slot, each byte after the
first is counted in FC_REPLACED and replaces the bytes before it, so only the last
byte of the slot is decoded for action, and only that byte can count in
FC_CORRECTED, FC_UNCORRECTABLE or FC_UNASSIGNED. A corrected byte with an unassigned
code counts in both FC_CORRECTED and FC_UNASSIGNED. A byte that turns out
uncorrectable or unassigned leaves the slot without a command. A byte received before lock is counted
in FC_PRELOCK and discarded, and is not decoded. The lock cycle belongs to slot 0.

Crossing and period counters
----------------------------

Each slot has a 12-bit crossing number and a 16-bit period number. Slot 0 has
crossing 0 and period 0. The crossing number of each later slot is one more than
that of the slot before, except that it wraps to 0 after the value PERIOD_LEN,
and the period number increments by one (modulo 2^16) in the slot where the
crossing number wraps. The crossing number also wraps to 0 when the slot before had
a number above PERIOD_LEN, which happens after PERIOD_LEN is lowered. A
crossing-counter reset acting at slot s gives slot s crossing 0. It does not touch
the period number, which still increments at slot s when slot s-1 had a crossing
number of PERIOD_LEN or more. A period reset acting at slot s
gives slot s period 0 without touching the crossing number. Slots before s keep
their numbers. The trigger frame carries the low 8 bits of the crossing number as
its tag, and the readout record carries the crossing number and the low three bits
of the period number.

Calibration and encoding
------------------------

All arithmetic is on integers. Shifting right by k with rounding means adding
2^(k-1) for k > 0 and then shifting arithmetically right by k (round half up). A
shift of 0 leaves the value unchanged. Saturation to a range clamps into it.

Capture
~~~~~~~

For every channel c with sample x:

#. d = max(x - PED[c], 0), 12 bits unsigned.
#. e = min((d * GAIN[c]) >> 4, 65535), a 16-bit energy. The shift truncates, so the
   gain is a Q2.8 value (256 is a gain of 1) and the energy is in sixteenths of an
   ADC count. A full-scale sample with any gain above 256 saturates.
#. If e < ZS[c] then e = 0 and the raw value r = 0. Otherwise r = d.
#. a = min(round_shift(e * SCALE, ACT_SHIFT), 255), the 8-bit unsigned activation.

The raw values r (12 bits each) are what the latency buffer stores and the readout
record carries. The energy sum is E = sum of e over the channels not masked by
DEAD_MASK (at most 22 bits), sent as min(E >> ESUM_SHIFT, 1023), truncating.

Dead-channel mask
~~~~~~~~~~~~~~~~~

DEAD_MASK marks channels whose samples must not reach the network. Bit j of
DEAD_MASK register k masks the channel at grid row k and column j (channel 8k + j).
The activation of a masked channel is replaced by the rounded mean of its live
neighbors, which are the channels directly above, below, left and right of it that
lie on the grid and are not masked. With n the number of live neighbors and S the
sum of their activations a, the replacement is

a' = (2S + n) div (2n) for n > 0, and a' = 0 for n = 0.

This rounds half up. Neighbors always give their own activations a, never a
replaced value, so the result does not depend on the order of evaluation. Unmasked
channels keep a' = a. The grid A of the convolution at either stride, and the
activations against which the decoder's error is taken, are the replaced grid a'.

A masked channel adds 0 to the energy sum E. Its raw value r is stored in the latency
buffer and carried by the readout record unchanged, and the trigger frame and the
record keep their formats. With DEAD_MASK at its reset value of 0 the block computes
exactly as without masking.

Convolution
~~~~~~~~~~~

Eight filters of 3x3 run with stride 2 and zero padding 1 over the 8x8 activation
grid A, giving outputs for filter f at row i and column j (i, j = 0 to 3):

y = CB[f] + sum over u, v = 0 to 2 of CW[f][u][v] * A[2i-1+u][2j-1+v],

where A outside the grid is 0, the weights CW are signed 8-bit and the bias CB is
signed 16-bit in units of one product. The sum fits in 21 bits signed.
The output activation is min(round_shift(max(y, 0), CONV_SHIFT), 255).

Dense layer
~~~~~~~~~~~

The 128 convolution outputs form the input vector h with index n = 16f + 4i + j.
Latent k (k = 0 to 15) is

z = DB[k] + sum over n of DW[k][n] * h[n],

with signed 8-bit weights and a signed 16-bit bias in units of one product, which
fits in 25 bits signed. The latent is round_shift(z, DENSE_SHIFT) saturated to the
signed W-bit range -2^(W-1) to 2^(W-1) - 1, where W is the latent width of
`Latent width and link`_. At the reset value W is 6 and the range is -32 to 31.
Every unit that reads a latent (the scorer, the decoder and the trigger frame)
takes it as a signed 6-bit value, the W-bit value sign-extended.

Scorer
~~~~~~

score = sum over k of IV[k] * (latent[k] - MEAN[k])^2,

with signed 6-bit means and unsigned 8-bit inverse variances. The means stay 6-bit
words at every latent width, and a host programs them inside the W-bit range of the
latents. The score is at most
16 x 255 x 63^2 = 16,193,520 and is exact in 24 bits. The distance bit t (t = 0, 1)
is set when score > THR[t], with THR[t] a 24-bit unsigned threshold.

Decoder
~~~~~~~

The decoder rebuilds the 8x8 activation grid from the slot's 16 latents z, the
signed values of `Dense layer`_, sign-extended to 6 bits. Its dense layer gives the
128 values h'[n], n = 16f + 4i + j (filter f, row i, column j as in the
convolution's output):

s = EB[n] + sum over k of EW[n][k] * z[k],

h'[n] = min(round_shift(max(s, 0), DEC_DENSE_SHIFT), 255),

with signed 8-bit weights and signed 16-bit biases in units of one product. The sum
fits in 18 bits signed.

The transposed convolution mirrors the encoder's convolution, with the same index
relation and zero padding. For every grid row r and column c (0 to 7),

y = TB + sum of TW[f][u][v] * h'[16f + 4i + j] over all f, i, j, u, v with
2i - 1 + u = r and 2j - 1 + v = c,

x'[r][c] = min(round_shift(max(y, 0), DEC_CONV_SHIFT), 255),

with u, v = 0 to 2, signed 8-bit weights TW and one signed 16-bit bias TB. The sum
fits in 22 bits signed.

The reconstruction error compares the rebuilt grid with the slot's activations a'[c]
after the dead-channel mask (`Dead-channel mask`_), for channel c = 8r + c':

err = sum over the 64 channels of (a'[c] - x'[c div 8][c mod 8])^2.

It is at most 64 x 255^2 = 4,161,600 and is exact in 22 bits. The reconstruction bit
t is set when err > RTHR[t], with RTHR[t] a 24-bit unsigned threshold.

Anomaly bits
~~~~~~~~~~~~

Each anomaly bit t is formed from the distance bit and the reconstruction bit t by
its 2-bit field of ANOMALY_MODE.

=====  ==============  =================================================
Mode   Name            Anomaly bit t
=====  ==============  =================================================
0      distance        distance bit (the reset value)
1      reconstruction  reconstruction bit
2      either          distance bit OR reconstruction bit
3      both            distance bit AND reconstruction bit
=====  ==============  =================================================

The decoder is enabled when either field of ANOMALY_MODE is not 0. With both fields
at 0 the anomaly bits are those of the distance score alone, and the decoder's words,
store and counters play no part, as described in `Decoder enable`_.

Accumulators are wide enough never to wrap, so saturation happens only where stated
above.

Layer shape
~~~~~~~~~~~

The SHAPE register selects which part of the network a frame runs through. Its
reset value is the network described above: stride 2, eight convolution filters,
16 latents and eight decoder filters. Every shape keeps the latency, one frame per
slot and the flagging rules.

============  =====  ===========================================================
Field         Bits   Meaning
============  =====  ===========================================================
CONV_FILTERS  2:0    encoder convolution filters in use minus one (F = field +
                     1), 1 to 8 at stride 2 and 1 or 2 at stride 1
CONV_STRIDE   3      convolution stride minus one, 1 for stride 2 and 0 for
                     stride 1
LATENTS       7:4    latents in use minus one (K = field + 1)
DEC_FILTERS   10:8   decoder filters in use minus one (D = field + 1)
LATENT_BITS   13:11  latent width W stored as 6 - W: 0 to 4 for 6 to 2 bits,
                     5 to 7 refused
LINK_HALF     14     trigger link width: 0 for four 32-bit words per frame, 1
                     for four 16-bit words
============  =====  ===========================================================

Bit 15 reads as 0 and is ignored on write. LATENT_BITS and LINK_HALF are 0 at
reset, so every SHAPE value with bits 15:11 at 0 has the meaning it had before
these fields existed.

A shape with stride 1 and more than two filters (CONV_STRIDE 0 and CONV_FILTERS 2
to 7) is refused as described in `Register map`_.

At stride 2 the convolution is the one of `Convolution`_, and only filters f < F
are used. At stride 1 the convolution takes valid windows only. For every filter
f < F and every centre row r and column c from 1 to 6,

y = CB[f] + sum over u, v = 0 to 2 of CW[f][u][v] * A[r-1+u][c-1+v],

and the output activation is min(round_shift(max(y, 0), CONV_SHIFT), 255) as at
stride 2. Every other convolution output is 0: filters from F on at either stride,
and at stride 1 everything outside the 6x6 centres of filters 0 and 1.

The dense layer's input vector h keeps its 128 indices n = 16g + 4q + p (g = 0 to
7, q = 0 to 3, p = 0 to 3). At stride 2, h[n] is the output of filter g at row q
and column p, as in `Dense layer`_, and is 0 for g >= F. At stride 1, index n
carries the output of lane l = 4g + p in step q, which is:

- 0 for q = 0, for l >= 24 and for l >= 12F;
- otherwise the output of filter f = l div 12 at centre row r = 2q - 1 + ((l mod 12)
  div 6) and centre column c = (l mod 6) + 1.

So at stride 1 the values of filter 0 lie at g = 0 to 2 and those of filter 1 at
g = 3 to 5, in the following order for q = 1 to 3. A host lays out a trained
network's dense weights DW[k][n] in this order.

=======  ==========================  ==========================
g        p = 0, 1, 2, 3              centre (r, c) of filter f
=======  ==========================  ==========================
0, 3     (2q-1, 1) to (2q-1, 4)      f = 0 for g = 0, 1 for g = 3
1, 4     (2q-1, 5), (2q-1, 6),       f = 0 for g = 1, 1 for g = 4
         (2q, 1), (2q, 2)
2, 5     (2q, 3) to (2q, 6)          f = 0 for g = 2, 1 for g = 5
6, 7     0                           none
=======  ==========================  ==========================

Latents k < K are computed as in `Dense layer`_ from this h. Latents k >= K are 0,
whatever their bias and weights, and the trigger frame carries 0 in their fields.
The score sums over the latents in use only,

score = sum over k < K of IV[k] * (latent[k] - MEAN[k])^2.

The decoder takes the same latent vector, so latents from K on enter it as 0. Its
dense layer computes h'[n] for n div 16 < D as in `Decoder`_, and h'[n] is 0 for
n div 16 >= D. The transposed convolution sums over filters f < D only, with the
same bias TB.

Latent width and link
~~~~~~~~~~~~~~~~~~~~~

A module on a trigger link of half the bandwidth (a serializer of 16 bits per
cycle) is served by narrower latents. LATENT_BITS sets the width W of every latent,
and LINK_HALF selects the half link, on which each frame is 64 bits, sent as four
16-bit words (`Half link`_). The latent field of the frame holds 96 bits on the
full link and 32 bits on the half link, and the latents in use must fit it,
K x W <= 96 or K x W <= 32. A SHAPE write that breaks this, or whose LATENT_BITS is
5 to 7, is refused as a whole as described in `Register map`_.

=====  =======================  =======================
W      Most latents, full link  Most latents, half link
=====  =======================  =======================
6      16                       5
5      16                       6
4      16                       8
3      16                       10
2      16                       16
=====  =======================  =======================

The dense layer saturates each latent to the signed W-bit range. A host chooses
DENSE_SHIFT so that the latents use that range. The trigger frame carries latent k
(k < K) in W bits from bit W x k of the latent field upwards, as the low W bits of
its value, and the remaining bits of the field are 0. At W = 6 and K = 16 on the
full link this is the layout of `Frames`_ without change.

The framer samples LATENT_BITS and LINK_HALF once per slot, in the cycle of its
request (cycle 30 of the slot), from its own copy of SHAPE, which follows the
register one cycle later. A frame therefore takes the format that SHAPE held in
cycle 29 of its slot, and keeps it for its four words. The dense layer reads
LATENT_BITS from its own copy in the same way when it saturates the latents. A frame in flight while SHAPE changes may be saturated at one width and
packed at the other. Because only the low W bits of each latent are packed, a
latent never reaches its neighbour's field, and such a frame is marked suspect
anyway, since SHAPE changes only in the configuration state.

A change of LINK_HALF changes what the receiver must decode, so a host follows
every write that changes it with a link reset (`Set-up of a half-link module`_).

Parameters
----------

Address map
~~~~~~~~~~~

The model is 2,373 encoder words and 2,253 decoder words of 16 bits in one parameter
space, addressed by the 13-bit PARAM_ADDR. Bit 12 selects the store: encoder words
are at 0 to 2,372 and decoder words at 4,096 to 6,348. Each word is used at the width
in the tables, taken from its low bits. The upper bits are stored and read back but
not used. Signed values are two's complement.

Encoder words:

===========  =====  ==========================  =========  ======
Address      Count  Contents                    Width      Signed
===========  =====  ==========================  =========  ======
0-63         64     pedestal PED[c]             12         no
64-127       64     gain GAIN[c]                10         no
128-191      64     zero-suppression ZS[c]      16         no
192          1      module scale SCALE          8          no
193-264      72     CW[f][u][v] at 193+9f+3u+v  8          yes
265-272      8      CB[f]                       16         yes
273-2320     2048   DW[k][n] at 273+128k+n      8          yes
2321-2336    16     DB[k]                       16         yes
2337-2352    16     MEAN[k]                     6          yes
2353-2368    16     IV[k]                       8          no
2369, 2370   2      THR[0] bits 15:0, 23:16     16, 8      no
2371, 2372   2      THR[1] bits 15:0, 23:16     16, 8      no
===========  =====  ==========================  =========  ======

Decoder words:

===========  =====  ============================  =========  ======
Address      Count  Contents                      Width      Signed
===========  =====  ============================  =========  ======
4096-6143    2048   EW[n][k] at 4096+16n+k        8          yes
6144-6271    128    EB[n] at 6144+n               16         yes
6272-6343    72     TW[f][u][v] at 6272+9f+3u+v   8          yes
6344         1      TB                            16         yes
6345, 6346   2      RTHR[0] bits 15:0, 23:16      16, 8      no
6347, 6348   2      RTHR[1] bits 15:0, 23:16      16, 8      no
===========  =====  ============================  =========  ======

Golden copy and working copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each store (encoder and decoder) behaves as described in this section on its own
words, and the two run side by side without sharing a cycle, a counter or a log.
Every word is held twice. The golden copy sits in SRAM under SECDED (16 data bits,
6 check bits) and keeps its contents through a hard reset. The working copy is in
flops beside the arithmetic, at the word's own width, with one parity bit over the
data and the word's address. The scrubber sweeps the golden copy in address order,
one word per cycle, decodes each word and writes it to the working copy. A round,
from one sweep read of word 0 to the next, takes at most 2,560 cycles in every
state. A loaded word is refreshed ahead of the sweep. After a hard reset the
working copy is complete within 2,747 cycles, because up to the round's
interruption budget of 187 cycles can be spent before the sweep first reads
word 0.

Every working word is checked in each cycle that the datapath uses it. A parity hit
sets suspect on the slot being computed, and the word is scrubbed ahead of the
sweep. A word found with a single-bit golden error is corrected on its way to the
working copy, and in the run state it is also written back to the SRAM. A word
found uncorrectable is not written to the working copy. It is counted in
GOLDEN_UNCORRECTABLE and its address is logged in BAD_ADDR, and parity reports for
it are ignored until it is loaded again. The decoder's store counts in
DEC_GOLDEN_CORRECTED and DEC_GOLDEN_UNCORRECTABLE and logs in DEC_BAD_ADDR, and the
decoder's parity hits count in DEC_PARITY_HITS. GOLDEN_CORRECTED,
GOLDEN_UNCORRECTABLE, PARITY_HITS and BAD_ADDR see the encoder's words only.

Words read by a shape
~~~~~~~~~~~~~~~~~~~~~

Parity is checked only on the working words that the shape reads, and only in the
cycles in which it reads them. The stores, their address maps and the sweep do not
depend on the shape. A word that the shape does not read sets no suspect bit, counts
no parity hit and is not scrubbed ahead of the sweep, and the sweep repairs it
within its round like every other word. The result of a frame never depends on such
a word.

========================  ==================================================================
Words                     Read by the shape when
========================  ==================================================================
PED, GAIN, ZS, SCALE      always
CW[f][u][v], CB[f]        f < F, in steps 0 to 3 at stride 2 and in steps 1 to 3 at stride 1
DW[k][n]                  k < K and index n carries an output in use (`Layer shape`_), in
                          step q = (n div 4) mod 4
DB[k], MEAN[k], IV[k]     k < K
THR                       always
EW[n][k]                  n div 16 < D and k < K
EB[n]                     n div 16 < D
TW[f][u][v]               f < D
TB, RTHR                  always
========================  ==================================================================

At stride 1 the words of filters 0 and 1 are read by the three filter units of their
filter, and a parity hit in one of them is reported and scrubbed at that word's own
address like any other. The decoder's words are read only while the decoder is
enabled.

Because the sweep reads every word of an enabled store whatever the shape, a host
must load every word of each enabled store before the run state, and write 0 to the
words that the shape does not read. A golden word left with its power-up contents
would otherwise be counted as corrected or uncorrectable in every round.

Decoder enable
~~~~~~~~~~~~~~

While the decoder is disabled (ANOMALY_MODE 0) its store does not sweep, makes no
write-back and counts nothing, DEC_BAD_ADDR is left as it is, the decoder reports no
parity hit and sets no suspect bit, and its result is not used. Loads and readbacks
of decoder words work as in the enabled state, but a load does not refresh the
working copy. The golden SRAM keeps random contents from power-up until it is
loaded, and none of them shows in any counter or flag while the decoder is disabled.

ANOMALY_MODE changes only in the configuration state. When the decoder becomes
enabled, its store's sweep starts at decoder word 4,096 and runs as in the
encoder's store. STATUS bit 7 (DEC_SWEPT) rises once that sweep has read every
decoder word and written its working copy, and it falls when the decoder is
disabled. While the decoder is enabled, the run state is entered only with DEC_SWEPT
set, so a run request made earlier stays pending until then. This takes at most
2,560 cycles from the write of ANOMALY_MODE, plus the cycles of any loads in
between. DEC_SWEPT rises when the sweep's read of the last decoder word (6,348) has been
decoded and, unless it is uncorrectable, written to the working copy. Uncorrectable
words are counted and logged as usual and do not hold DEC_SWEPT back.
Disabling and enabling the decoder again starts a new round.

Loads and readback
~~~~~~~~~~~~~~~~~~

Software loads a word by writing PARAM_ADDR and then both bytes of PARAM_DATA, low
byte first. Writing the high byte commits the word to the golden copy at
PARAM_ADDR and increments PARAM_ADDR. The scrubber then refreshes the working copy
of that word ahead of the sweep (for a decoder word only while the decoder is
enabled). Loads are accepted only in the configuration state and only for addresses
0 to 2,372 and 4,096 to 6,348. Any other load is refused: the golden copy and
PARAM_ADDR are left unchanged, REFUSED_WRITES counts it and the REFUSED flag is set.
PARAM_ADDR increments from 2,372 to 2,373 and from 6,348 to 6,349 like any other
address, and wraps from 8,191 to 0.

Reading a word back uses the same registers. Completing a write of PARAM_ADDR starts
a readback of that address into the readback register. Reading the low byte of
PARAM_DATA latches the readback register into the read snapshot, increments
PARAM_ADDR and starts the readback of the new address. Reading the high byte returns
the snapshot's high byte. The readback returns the corrected golden word, and
PARAM_STATUS describes the readback register, so after a low-byte read of
PARAM_DATA it describes the readback of the next address. A readback of an address
outside 0 to 2,372 and 4,096 to 6,348 returns 0. A readback completes within 64 cycles, well inside one I2C byte.
Readback is allowed in both states. A load starts no readback, so a host writes
PARAM_ADDR before it reads words back.

After the high byte of PARAM_DATA, whether written or read, the register pointer
returns to the low byte, so a single I2C transfer can stream any number of words.

Trigger link
------------

Frames
~~~~~~

Each slot after lock gives one 128-bit frame, sent as four 32-bit words with bits
127:96 first. A data frame is sent for a slot with a frame, and an idle control
frame for a slot without one. This section describes the full link (LINK_HALF 0),
and `Half link`_ the 64-bit frame of the half link.

=======  ================================  =======================================
Bits     Data frame                        Control frame
=======  ================================  =======================================
127:126  2'b10                             2'b01
125:118  crossing tag                      crossing tag
117:116  anomaly bits, bit 116 is bit 0    frame type: 0 idle, 1 alignment, 2 PRBS
115:20   latent field                      payload
19:10    energy sum                        0
9        suspect                           0
8        throttle                          throttle
7:0      CRC-8 over bits 127:8             CRC-8 over bits 127:8
=======  ================================  =======================================

The latent field holds latent k at bits 20+Wk+W-1:20+Wk for k < K and 0 above
(`Latent width and link`_), the best-choice list (`Best-choice payload`_) or the
super cells (`Super-cell payload`_), as TRIG_PAYLOAD selects. At the reset value of
SHAPE, latent k is at bits 20+6k+5:20+6k. The idle payload is
zero. The alignment payload is
96'hBCBC_BCBC_BCBC_BCBC_BCBC_BCBC.
The PRBS payload is 96 successive bits of PRBS-7, the first of them in bit 115. The
generator is a 7-bit register g set to 7'h7F at the start of the PRBS frames of each
training. Each bit is b = g[6] ^ g[5], after which g becomes {g[5:0], b}. The
sequence runs on from one PRBS frame to the next.

CRC-8 uses the polynomial x^8 + x^2 + x + 1 (8'h07), initial value 8'h00, no
reflection and no final inversion (CRC-8/SMBUS), over bits 127 down to 8 in that
order.

Throttle in the frame of slot n is high when all eight derandomizer entries are in
use in phase 1 of slot n+8, as defined in `Occupancy and drops`_.

Half link
~~~~~~~~~

With LINK_HALF set, each slot after lock gives one 64-bit frame with the fields of
the full frame in the same order. Only the latent field and the payload are
narrower.

=======  ================================  =======================================
Bits     Data frame                        Control frame
=======  ================================  =======================================
63:62    2'b10                             2'b01
61:54    crossing tag                      crossing tag
53:52    anomaly bits, bit 52 is bit 0     frame type: 0 idle, 1 alignment, 2 PRBS
51:20    latent field                      payload
19:10    energy sum                        0
9        suspect                           0
8        throttle                          throttle
7:0      CRC-8 over bits 63:8              CRC-8 over bits 63:8
=======  ================================  =======================================

The latent field holds latent k at bits 20+Wk+W-1:20+Wk for k < K and 0 above
(`Latent width and link`_), entries 0 and 1 of the best-choice list, or the codes of
the super cells.

The frame is sent as four 16-bit words on ``trig_data_o[15:0]``, bits 63:48 first,
in the cycles of the full link's four words (cycles 32 to 35 of the slot).
``trig_data_o[31:16]`` is 0 in every cycle of a half-link frame.
``trig_valid_o`` and ``trig_first_o`` behave as on the full link. The idle payload
is zero and the alignment payload is 32'hBCBC_BCBC, the low 32 bits of the full
link's. The PRBS payload is the next 32 bits of the same PRBS-7 sequence, the first
of them in bit 51. CRC-8 is computed as on the full link, over bits 63 down to 8.
Because the CRC starts from 0, this equals the CRC of the same 56 bits with 64 zero
bits in front of them.

The readout record does not depend on LINK_HALF or LATENT_BITS.

Best-choice payload
~~~~~~~~~~~~~~~~~~~

TRIG_PAYLOAD selects what the latent field of a data frame carries. At its reset
value 0 it carries the latents as described above, and with TRIG_PAYLOAD 2 the super
cells (`Super-cell payload`_). With TRIG_PAYLOAD 1 it carries
the best-choice list, the N channels of the frame with the highest energy codes,
with N = 6 on the full link and N = 2 on the half link. The list fills the field on
both links, so no combination of settings is refused for it, and LATENTS and
LATENT_BITS do not change it. Every other field of the frame keeps its meaning,
because the network runs on in every payload: the anomaly bits, the energy sum,
suspect, throttle and CRC-8 are the same as with the latents. Control frames do not
depend on TRIG_PAYLOAD.

The energy of channel c is its 16-bit energy e after zero suppression
(`Capture`_), the value that the energy sum adds, and 0 when DEAD_MASK masks the
channel. It is sent as a 10-bit floating code, truncated:

- an energy E below 64 has the code E;
- otherwise, with p the position of the leading one of E (6 to 15), the code holds
  the exponent p - 5 in bits 9:6 and the six bits of E below the leading one,
  E[p-1:p-6], in bits 5:0.

A code with exponent x > 0 and mantissa m stands for the energy (64 + m) << (x - 1).
The code is exact below 128, never decreases as E grows, and 65,535 has the code
703.

One key decides both which channels are chosen and their order: a higher code comes
first, and of two equal codes the lower channel number. Every frame therefore has
exactly one list. Energies that share a code are ranked by channel number and not by
their untruncated values, so of channels 0 to 5 at energy 128 and channel 6 at 129
the full link sends channels 0 to 5.

Entry k of the list (k = 0 the first) takes bits 16k+15:16k of the latent field,
the channel number in bits 15:10 of the entry and its code in bits 9:0. On the full
link entry k lies at frame bits 20+16k+15:20+16k, and on the half link entries 0 and
1 lie at bits 35:20 and 51:36. An entry whose code is 0 is sent as 16 zero bits, so a
frame with fewer than N channels above energy 0 ends its list with zero entries,
and a frame without energy has an all-zero field.

The latency, the slot grid and every other output are the same in every payload. A
frame is marked suspect in the best-choice payload for every cause that marks it with
the latents, and also when a register of the best-choice unit that holds the slot's
data fails parity (`Frame flags`_).

The list in a data frame is always that of the frame's own slot. This holds for the
first data frames after a hard reset or a grid recovery, because the frames in flight
at the reset are lost together with their lists (`Grid recovery`_), and across changes
of TRIG_PAYLOAD, SHAPE and DEAD_MASK, because a list is formed in every slot after lock
whatever the settings.

TRIG_PAYLOAD is a setting, written only in the configuration state, so every frame
in flight while it changes is suspect. The encoder selects the payload with its own
copy of TRIG_PAYLOAD in cycle 18 of the slot, and the framer takes it from its own
copy with the format in cycle 30 (`Latent width and link`_). Both copies follow the
register one cycle later. The framer packs the latents W bits apart at
TRIG_PAYLOAD 0 and passes the field unchanged at 1 and 2, on the half link its bits
31:0. A frame in flight during a change may be selected under one value and packed
under the other. It is then suspect like every frame of the configuration state, and
its latent field is the selected payload's bits, passed unchanged or packed W bits
apart.

Super-cell payload
~~~~~~~~~~~~~~~~~~

With TRIG_PAYLOAD 2 the latent field carries the energy of the frame summed over four
super cells of 4x4 channels. Cell k = 2a + b (a, b = 0 or 1) holds grid rows 4a to
4a+3 and columns 4b to 4b+3, so cell 0 is the top left quarter of the grid, cell 1 the
top right, cell 2 the bottom left and cell 3 the bottom right.

====  =====  =======  ==========================
Cell  Rows   Columns  Channels
====  =====  =======  ==========================
0     0-3    0-3      0-3, 8-11, 16-19, 24-27
1     0-3    4-7      4-7, 12-15, 20-23, 28-31
2     4-7    0-3      32-35, 40-43, 48-51, 56-59
3     4-7    4-7      36-39, 44-47, 52-55, 60-63
====  =====  =======  ==========================

The energy of a channel is the one that the best-choice list codes, its 16-bit energy
after zero suppression and 0 for a masked channel (`Best-choice payload`_). The sum S
of a cell is the exact sum of the energies of its 16 channels, at most 16 x 65,535 =
1,048,560, so it fits in 20 bits.

The peak of a cell is the position of its highest energy within the cell,
4 x (row - 4a) + (column - 4b), from 0 at the top left to 15 at the bottom right. Of
equal energies the lower position wins, so a cell without energy has peak 0. The peak
compares the energies themselves and no code.

The cells fill the field on both links, so no combination of settings is refused for
them, and LATENTS and LATENT_BITS do not change them. Every other field of the frame
keeps its meaning, as with the best-choice list.

On the full link cell k takes bits 24k+23:24k of the latent field, with its peak in
bits 23:20 of the cell and its sum in bits 19:0.

====  ===========  ===============  ==============
Cell  Field bits   Peak at frame    Sum at frame
                   bits             bits
====  ===========  ===============  ==============
0     23:0         43:40            39:20
1     47:24        67:64            63:44
2     71:48        91:88            87:68
3     95:72        115:112          111:92
====  ===========  ===============  ==============

The four sums add up to the energy sum E of `Capture`_ before ESUM_SHIFT, so a
receiver can check the cells against the frame's energy sum. In every full-link data
frame whose suspect bit is clear, min((S0 + S1 + S2 + S3) >> ESUM_SHIFT, 1023) equals
bits 19:10, whatever the value of ESUM_SHIFT.

The half link sends no peaks. There cell k takes bits 8k+7:8k of the latent field,
frame bits 20+8k+7:20+8k, so the cells lie at bits 27:20, 35:28, 43:36 and 51:44. Each
holds an 8-bit floating code of the cell's sum, truncated:

- a sum S below 8 has the code S;
- otherwise, with p the position of the leading one of S (3 to 19), the code holds
  the exponent p - 2 in bits 7:3 and the three bits of S below the leading one,
  S[p-1:p-3], in bits 2:0.

A code with exponent x > 0 and mantissa m stands for the sum (8 + m) << (x - 1), and
a code with exponent 0 for m. The code equals the sum below 16, so it is exact there,
and it never decreases as S grows. The largest sum, 1,048,560, has the code 0x8F, so
codes above 0x8F do not occur.

=========  ============  ============
Sum        Code          Stands for
=========  ============  ============
0 to 7     0x00 to 0x07  0 to 7
8          0x08          8
15         0x0F          15
16         0x10          16
17         0x10          16
65,535     0x6F          61,440
1,048,560  0x8F          983,040
=========  ============  ============

A frame is marked suspect in the super-cell payload for every cause that
marks it with the latents, and also when a register of the super-cell unit that holds
the slot's data fails parity (`Frame flags`_).

The cells in a data frame are always those of the frame's own slot, for the same
reasons as the list. TRIG_PAYLOAD changes to and from 2 as described for the list in
`Best-choice payload`_, so every frame in flight while it changes is suspect. The
encoder forms the cells or the codes in cycle 6 of the slot with its own copy of
LINK_HALF, which follows SHAPE one cycle later, so the field is formed for the link
that SHAPE held in cycle 5 and packed for the link that it held in cycle 29
(`Latent width and link`_). LINK_HALF changes only in the configuration state, so every
frame in flight while it changes is suspect too. Such a frame may be formed for one
link and packed for the other. Its latent field on the full link is then the four
codes in bits 31:0 and 0 above, and on the half link bits 31:0 of the full-link cells.

Training
~~~~~~~~

A link reset acting at slot s replaces the frames of slots s to s+ALIGN_LEN-1 with
alignment frames and those of the next PRBS_LEN slots with PRBS frames. Normal
frames resume after that. A link reset during training restarts it. Each replaced
frame is counted in TRAINING_FRAMES, and each link reset command in LINK_RESETS.
With ALIGN_LEN or PRBS_LEN at 0 that part is skipped. Training frames take the
format of their slot like any other frame, and the PRBS-7 sequence advances by the
payload width of each PRBS frame, 96 bits on the full link and 32 on the half link.

Set-up of a half-link module
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a hard reset SHAPE is at its reset value, so the block sends 128-bit frames.
A module whose serializer passes 16 bits per cycle delivers only bits 111:96,
79:64, 47:32 and 15:0 of them, and its receiver cannot decode these frames. The
host must therefore, after every hard reset and after every change of LINK_HALF,
write SHAPE in the configuration state and then send a link reset. From the first
training frame of that link reset on, every frame has the new format. The frames
sent before it are all in the configuration state and so carry no data that a
trigger could use.

Accept readout
--------------

Accepts
~~~~~~~

An accept acting at slot s reads out slot s - L, where L is the LATENCY register
(32 to 250). Slot s - L is stored and readable when L is not greater than s. When
L > s (counting slots since the last lock) the accept gets a no-data record, so no
frame captured before a hard reset is ever read out. Accepts are numbered from 0
after a hard reset in the order they act, modulo 2^24, and every accept consumes
one event number, whether it is read out, answered with no data, dropped with an
empty record or lost.

Occupancy and drops
~~~~~~~~~~~~~~~~~~~

The derandomizer has eight entries. The decision for an accept acting at slot s is
made in phase 1 of slot s (cycle d). An entry is in use from cycle d+1 after the
decision that took it until the cycle in which the last data word of its record is
transferred, inclusive. The last data word is word 25 of a data record and word 1 of
a no-data record. A transfer is a cycle with ``ro_valid_o`` and ``ro_ready_i`` high.

When fewer than eight entries are in use in cycle d, the accept takes an entry
(for a data record or a no-data record). Otherwise it is dropped. The drop is
counted in DROPPED_ACCEPTS and on the youngest entry in use. Each entry counts up
to 65,535 drops, which is about 4 ms of a stalled link with an accept in every
slot. A drop beyond that is counted in DROPPED_ACCEPTS and in LOST_RECORDS, sets
the LOST flag and sends no record.

Records leave in the order of their event numbers. After each entry's record the
serializer sends one empty record for each drop counted on that entry, with the
event numbers that follow the entry's own.

Records
~~~~~~~

Every record starts with a header word and ends with a trailer word. A data record
is 27 words, and the no-data and empty records are 2 words. ``ro_first_o`` is high
with the header and ``ro_last_o`` with the trailer. Gaps may appear between any two
words, and ``ro_valid_o`` stays high with the same word until it is transferred.

=====  ============================================================
Word   Data record
=====  ============================================================
0      header
1      tag: bits 31:20 crossing, 19:17 period bits 2:0, 16:0 zero
2-25   raw values: word 2+k is bits 32k+31:32k of the frame vector
26     trailer
=====  ============================================================

The frame vector is 768 bits with the raw value of channel c at bits 12c+11:12c.

=====  ===================================================================
Bits   Header
=====  ===================================================================
31:28  record type: 4'hA data, 4'hC no data, 4'hE empty (dropped accept)
27     raw suspect
26     the slot had no frame (framing error), raw values undefined
25     the slot's crossing and period numbers were unsynchronized (`Grid
       recovery`_)
24     zero
23:0   event number
=====  ===================================================================

=====  ===================================================================
Bits   Trailer
=====  ===================================================================
31     a raw-value codeword was uncorrectable and is sent as read
30     the metadata codeword was uncorrectable and is sent as read
29     a single-bit error was corrected in this record
28     a parity hit in the serializer registers while sending this record
27:16  zero
15:0   CRC-16
=====  ===================================================================

Header bits 27 to 24 and trailer bits 31 to 16 are zero in no-data and empty
records. The CRC-16 covers every bit of the record before it, word 0 first and bit
31 first, including trailer bits 31:16. It uses the polynomial 16'h1021, initial
value 16'hFFFF, no reflection and no final inversion (CRC-16/IBM-3740, check value
16'h29B1).

Score histogram
---------------

The block counts the frames of a period into 32 bins by their anomaly score, so that
a host can follow the score distribution and set the thresholds while the block runs.
It keeps two banks of 33 counters, 32 bins and EXCLUDED. The active bank counts, and
the frozen bank holds the previous period for the host to read. The histogram only
observes the trigger path, so no frame, flag, latency or counter of the trigger path
depends on it.

Setting and bins
~~~~~~~~~~~~~~~~

HIST_SETUP selects the value that is counted, the bin width and whether snapshot
commands close a period. It is a setting, written only in the configuration state,
and its reset value is 0x40 (distance score, shift 0, snapshot swaps). Bit 7 is
ignored and reads 0.

==============  ====  ==============================================================
Field           Bits  Meaning
==============  ====  ==============================================================
HIST_SOURCE     0     0: the distance score s (24 bits), 1: the reconstruction error
                      err (22 bits)
HIST_SHIFT      5:1   a frame with value v is counted in bin min(v >> HIST_SHIFT, 31)
HIST_SNAPSHOT   6     1: a counter-snapshot command swaps the banks
==============  ====  ==============================================================

Bin 31 collects every value from 31 x 2^HIST_SHIFT up, and a shift at or past the
width of the source puts every frame in bin 0. A bank counts with the HIST_SETUP value
that was in force when it became active, so a bank never mixes two settings. A
HIST_SETUP write that changes the value swaps the banks (`Banks and swaps`_), and the
new value applies from that swap on.

Counting
~~~~~~~~

Every slot after lock that carries a frame is counted once in the active bank, in its
bin or in EXCLUDED. Slots without a frame (framing errors) and the time before lock
are not counted. A frame is counted in EXCLUDED instead of its bin when any of these
holds:

- its suspect bit is set, so no bin moves in the configuration state;
- HIST_SOURCE is 1 while the decoder is disabled (ANOMALY_MODE 0);
- a histogram register holding its bin failed parity (`Histogram errors`_);
- its bin's word is marked uncorrectable in the active bank.

A frame sent to EXCLUDED while EXCLUDED itself is marked is counted nowhere. The only
other frame counted nowhere is the one whose update first finds its word
uncorrectable. Every count is 24 bits and saturates at 16,777,215, which a bin reaches
after about one second of frames.

A frame is counted in the bank that is active in cycle 30 of its slot, the cycle in
which its trigger frame is assembled. The count is written by the end of cycle 32.

Banks and swaps
~~~~~~~~~~~~~~~

The banks swap at a slot boundary, in phase 1 of a slot s, for any of these causes:

- a counter-snapshot command acts at slot s while HIST_SNAPSHOT of the active bank's
  setting is 1, so the swap is at the boundary at which SNAP_CROSSING is latched;
- the host writes HIST_CTRL with SWAP (bit 0) set, in either state; the swap is at the
  first slot boundary after the register file takes the write;
- a HIST_SETUP write is accepted with a value different from the one in force; the
  swap is at the first slot boundary after the write. A write of the value in force
  does not swap.

Causes that fall before the same boundary give one swap. Requests made before lock
wait for slot 0. At a swap of slot s:

- the active bank becomes the frozen bank, and the frozen bank becomes active and is
  cleared to zero together with its marks;
- HIST_SEQ increments by one, modulo 256;
- HIST_LAST_SETUP takes the setting with which the newly frozen bank counted, and
  HIST_LAST_CROSSING and HIST_LAST_PERIOD the crossing and period numbers of slot s
  (for a snapshot swap, the values of SNAP_CROSSING and SNAP_PERIOD);
- the active bank's setting takes the value of HIST_SETUP.

Cycle 30 of slot s - 8 falls in phase 1 of slot s, so the frames of slots up to s - 8
are counted in the newly frozen bank and those of slot s - 7 on in the new active
bank. The last count of the frozen bank is written in phase 3 of slot s, and the bank
then keeps its contents until the next swap makes it active.

A hard reset clears both banks and their marks, makes bank 0 active with the reset
setting, and sets HIST_SEQ, HIST_LAST_SETUP, HIST_LAST_CROSSING and HIST_LAST_PERIOD
to 0. CTRL.CLEAR clears the three histogram event counters and leaves the banks alone.

Reading the histogram
~~~~~~~~~~~~~~~~~~~~~

The frozen bank is read as 33 registers of four bytes, HIST_BIN0 to HIST_BIN31 at
0x70 + 4i and HIST_EXCLUDED at 0xF0, least significant byte first. Reading the first
byte latches the whole word into the read snapshot, from which the other three bytes
are read, like the wide registers (`I2C`_).

=====  ==============================================================================
Bits   Contents
=====  ==============================================================================
23:0   the count, corrected when a single bit of the word is in error
30:24  0
31     uncorrectable: the word is marked or its check bits show a double error. Bits
       23:0 then hold the word's data bits as stored.
=====  ==============================================================================

A read has no side effect. It writes nothing back and counts nothing, so a word with
one upset bit reads correctly every time, and a word with two reads as uncorrectable
until a swap clears it.

A swap may fall between two reads of one histogram. The host therefore reads HIST_SEQ,
then the bins, EXCLUDED and the latched values it needs, then HIST_SEQ again, and
keeps the values only when both HIST_SEQ reads agree. HIST_SEQ lies at 0x6F, just below
HIST_BIN0, so one auto-incrementing read from 0x6F returns HIST_SEQ and the whole bank.
At 1 Mbit/s such a read, the address byte and 133 data bytes, takes about 1.2 ms.

Histogram errors
~~~~~~~~~~~~~~~~

Every counter word holds 24 data bits and 6 SECDED check bits. The update of a frame
decodes the word it reads:

- a single error is corrected, the corrected count plus one is written back and
  HIST_CORRECTED counts one;
- an uncorrectable word is marked in its bank, HIST_UNCORRECTABLE counts one, nothing
  is written and the frame is counted nowhere. Later frames of that bin are counted in
  EXCLUDED until a swap clears the mark.

The bin of a frame waits in parity-protected registers from the cycle after its value
is known until cycle 30. When one of them fails parity while it holds the bin of a
frame, the frame is counted in EXCLUDED and HIST_PARITY_HITS counts one, once per
frame, whatever other cause also excludes the frame. Such a hit sets no suspect bit and does not count in PARITY_HITS, because the
trigger frame does not use the value. A hit in a register that holds no frame's bin
is not counted, and neither is a hit in the bin register of the source that the active
setting does not select.

The setting, the bank pointer, HIST_SEQ, the swap request, the latched values, the
marks and the control of the update are triplicated, so a single upset in them is
outvoted and counted in TMR_CORRECTED, and every value read stays the same.

Watchdog
--------

Triplication corrects any single upset, but an upset of two copies of one register, a
transient on a reset net or an upset of a memory macro can still leave a unit stuck or
out of step, a single-event functional interrupt (SEFI). The block detects such a state
itself and recovers without the host. Five monitors each watch one condition against a
fixed bound that normal operation never reaches. When a bound is reached, the units
that the condition involves are reset for four cycles, so that a stuck scrubber or
readout never interrupts the trigger path.

Monitors
~~~~~~~~

=======  ===  ====================================================  ==========  ==========
Monitor  Bit  Condition                                             Bound       Recovery
=======  ===  ====================================================  ==========  ==========
FRAME    0    trigger word 0 out of place, or a frame at the ports  one         grid
              sent as an idle frame                                 occurrence
LOCK     1    a slot with a framing error in which ``fe_valid_i``   64 slots    grid
              is high in at least one cycle
SCRUB    2    an enabled weight store completes no sweep round      5,120       that store
                                                                    cycles
READOUT  3    a derandomizer entry is in use and ``ro_valid_o`` is  1,024       readout
              low                                                   cycles
I2C      4    ``sda_oe_o`` is high                                  2^21        I2C target
                                                                    cycles
=======  ===  ====================================================  ==========  ==========

The watchdog keeps its own record of the grid. It locks in the same cycle as the
timing unit (`Lock`_) and counts phases from it, so the FRAME monitor never relies on
the state that it checks. From cycle 32 of slot 0 on, ``trig_first_o`` must be high in
the phase of word 3 of every slot and low in the other three phases. A cycle that
breaks this rule trips FRAME. FRAME also trips in cycle 34 of a slot that carried a
frame at the ports (`Lock`_) but whose request reached the trigger framer marked as a
slot without a frame. A training frame in place of a data frame is not an idle frame.

LOCK counts consecutive slots. A slot that carries a frame, or in which ``fe_valid_i``
stays low in all four cycles, clears the count. Slot 0 counts like any other, also when
its only front-end word is the lock word. A slot is judged in phase 1 of the next slot,
so LOCK trips in phase 1 of the slot after the 64th.

The encoder's store is always enabled. The decoder's store is enabled while the
decoder is enabled (`Decoder enable`_). A round of a store's sweep takes at most
2,560 cycles, also while loads, readbacks and priority scrubs take the SRAM port, so
the SCRUB bound is twice the longest round.

An entry is in use as defined in `Occupancy and drops`_. A cycle with ``ro_valid_o``
high never counts for READOUT, whatever ``ro_ready_i`` does, so a stalled link never
trips it and a receiver that raises ``ro_ready_i`` only after it sees ``ro_valid_o``
does not hide a stuck readout.

The I2C bound is 32.8 ms, within the SMBus time-out range of 25 to 35 ms.

A monitor counts the consecutive cycles (the slots for LOCK) in which its condition
holds. The count is cleared in a cycle in which the condition does not hold, while
the monitor's WATCHDOG bit is clear, and from the trip until the recovery that it
requested has ended. FRAME and LOCK count only after the watchdog's lock, so after a
grid recovery they start again from the next lock. A condition that persists trips
again each time its bound is reached after a recovery.

Watchdog register
~~~~~~~~~~~~~~~~~

WATCHDOG at 0x6E holds one enable bit per monitor in bits 4:0. It is a setting,
written only in the configuration state, and its reset value 0x1F enables all five,
because a SEFI can happen before the host has configured the block. Bits 6:5 show
state and ignore writes.

===  ==========  ===========================================================
Bit  Name        Function
===  ==========  ===========================================================
0    FRAME       FRAME monitor enabled
1    LOCK        LOCK monitor enabled
2    SCRUB       SCRUB monitor enabled, for both stores
3    READOUT     READOUT monitor enabled
4    I2C         I2C monitor enabled
5    TAG_UNSYNC  read only, the crossing and period numbers are not synchronized
                 since a grid recovery (`Grid recovery`_)
6    RESTORING   read only, a store is restoring after a store or grid
                 recovery (`Store recovery`_)
7    0
===  ==========  ===========================================================

A monitor whose bit is clear never trips, and nothing is counted for it. A trip that
is waiting for its recovery still takes place when the bit is cleared.

Recoveries
~~~~~~~~~~

A trip in cycle t is the cycle in which the condition has held for the bound. The
units of the scope are then held in reset in cycles t+2 to t+5, exactly four cycles,
and leave reset at the clock edge that ends cycle t+5. The recoveries of the first
three kinds (grid, store and readout) run one at a time. When another of them holds
its units in reset in cycle t+2 or is itself waiting, the trip waits, and waiting
trips start in the order grid, encoder store, decoder store, readout, each in the
cycle after the last reset cycle of the recovery before it. FRAME and LOCK request the
same recovery, so a trip of either clears both counts until the grid recovery has
ended. TAG_UNSYNC and RESTORING are set from cycle t+2, also while the recovery waits.
The I2C recovery runs on its own.

=========  ======================================================  ====================
Recovery   Units reset                                             Counted in
=========  ======================================================  ====================
grid       phase counter and lock, fast-command decode, crossing   SEFI_RECOVERIES
           and period counters, encoder and decoder control with
           the side-band, trigger framer, latency-buffer write
           side and read sequencer
store      the store's sweep, priority queue, marks and SRAM port  SEFI_RECOVERIES
readout    accept controller, derandomizer, serializer and the     SEFI_RECOVERIES
           latency-buffer read sequencer
I2C        the I2C target                                          I2C_TIMEOUTS
=========  ======================================================  ====================

A recovery is counted in its first reset cycle. The sticky flag of FRAME, LOCK, SCRUB
or READOUT is set in the cycle of the trip, and WD_I2C with the I2C_TIMEOUTS count in
the first reset cycle (`Sticky flags`_). No recovery touches the register file
(settings, the run or configuration state, the staging byte and the snapshot), the
event counters and sticky flags, the score histogram, the golden SRAMs, the working
parameter words or the watchdog itself, which only a hard reset resets. The datapath
registers and memories that a hard reset leaves alone are also left alone by a
recovery.

Grid recovery
~~~~~~~~~~~~~

While the grid is in reset no slot exists. ``trig_valid_o`` and ``cal_pulse_o`` are
low, a trigger frame being sent is cut off, and fast commands are counted in
FC_PRELOCK and discarded, as before a lock. Frames in flight are lost: they are not
sent, not written to the latency buffer and not counted in the histogram. A data
frame is counted in SUSPECT_FRAMES when its request reaches the framer in cycle 30,
two cycles before its word 0, so the frame being sent and the next one can be counted
although the recovery cuts them off. A byte received before the reset is discarded
when the slot it acts at has not reached phase 1 by then. Its FC_CORRECTED, FC_UNCORRECTABLE or FC_UNASSIGNED event is counted only when
phase 0 of that slot came before the reset, and a discarded accept or link reset is
counted in neither ACCEPTS nor LINK_RESETS.

After the reset the grid locks to the first cycle with ``fe_valid_i`` and
``fe_first_i`` both high, as after a hard reset. Inputs are taken again from the
first cycle after the last reset cycle, which is cycle t+6 for a trip that did not wait
(`Recoveries`_). Slots are numbered from 0 again, with
crossing 0 and period 0, and ``trig_valid_o`` rises in cycle 32 of slot 0. The framer
sends the training sequence from slot 0 on, as for a link reset acting at slot 0
(`Training`_). These frames count in TRAINING_FRAMES and not in LINK_RESETS. Every
later frame leaves at the fixed latency.

The crossing and period numbers that restart at 0 no longer match the rest of the
detector, so a grid recovery sets TAG_UNSYNC. Every slot from slot 0 after the relock
up to the slot at which the later of a crossing-counter reset and a period reset acts
is unsynchronized. Its data frame has the suspect bit set and counts in
SUSPECT_FRAMES, and its data record has header bit 25 set. The slot at which the later
reset acts carries synchronized numbers and is not flagged, and TAG_UNSYNC clears at
that slot. A grid recovery while TAG_UNSYNC is set starts the wait for both resets
again. A hard reset clears TAG_UNSYNC.

The working words go on taking the stores' writes through a grid recovery. The stores
are not reset and their sweeps go on where they were, so the first round that a store
completes after the recovery may have started before it. A grid recovery puts each
enabled store in the restoring state with two rounds owed (`Store recovery`_). The count of the decoder's store is left as
it was while the decoder is disabled, because the store then writes no working word
and enabling the decoder starts a new round (`Decoder enable`_).

The readout keeps running. Records held in the derandomizer are sent, and a copy from
the latency buffer that the recovery cuts off completes its entry as a no-data record
with the entry's own event number. An accept acting at slot s after the relock, with
s < L, gets a no-data record (`Accepts`_), so no slot written before the recovery is
ever read out. The histogram counts nothing until frames reach the framer again, and
a swap request waits for the first slot boundary after the relock.

Store recovery
~~~~~~~~~~~~~~

A store recovery restarts the sweep of that store from word 0. Pending priority
scrubs and write-backs are lost, and their words are found again by parity at use or
by the sweep within one round. The golden SRAM and the working copy keep their
contents, and the trigger path runs on in either state.

The recovery puts the store in the restoring state, which counts the rounds that its
sweep still owes. The sweep restarts from word 0, so its first completed round is
full, and a store recovery raises the count to one unless it is already higher. A grid
recovery sets it to two (`Grid recovery`_). Every round that the store completes
lowers the count by one down to zero, except a round that ends between the trip of a
recovery of that store or of the grid and the last reset cycle of that recovery, which
lowers nothing. The store is restoring while its count is not zero, and WATCHDOG bit 6
is set while either store is restoring. The run state is entered only when no enabled
store is restoring, in addition to the rules of `States`_, so a load whose priority
scrub was lost in the configuration state reaches the working copy before any frame
reads it. STATUS bit 2 shows the run request pending meanwhile. A store that is
restoring while the run state is in force leaves it in force.

The register file passes a load or readback to a store as a request that is held
until the store takes it. A load that meets a store recovery waits and is written
after it, and a load never meets the recovery after it has been taken, because the
store moves the load into its SRAM port register in the cycle in which it takes it,
and that register, which no recovery resets, writes the golden SRAM at the next clock
edge. A readback taken before the recovery whose data has not returned gets none.
PARAM_STATUS bit 1 then stays clear until the next readback completes. While a store
has not taken the previous request, a further load to it is refused (REFUSED_WRITES
counts it and PARAM_ADDR stays), and a readback from it is not made and clears
PARAM_STATUS bit 1. Either happens only when a fault holds a store off for longer
than an I2C byte.

A store recovery also clears the store's bad-address log (BAD_ADDR or DEC_BAD_ADDR).
A recovery of the decoder's store clears DEC_SWEPT, which rises again in the cycle
after the store's first completed round.

Readout recovery
~~~~~~~~~~~~~~~~

A readout recovery loses every record that the readout owes: the records of the entries
in use with the empty records of their drops, the record being sent with the empty
records still due after it, and the records of accepts that act during the four reset
cycles. The event number and the count of records owed are kept outside the recovery.
The count is the number of accepts that took an entry or counted a drop on one, less
the number of records whose trailer has been transferred. Accepts keep their event
numbers, so the first record after a recovery shows the gap, and every accept is
counted in ACCEPTS as usual.

When the reset ends, the count of records owed is counted in LOST_RECORDS, one event
per cycle from the first cycle after the last reset cycle, and each event also sets
the LOST flag. A drop beyond the per-entry count in these cycles is counted after them.
LOST_RECORDS saturates at 65,535 like every event counter, which a recovery can reach
when long runs of drops were counted.

``ro_valid_o`` is low during the reset cycles, also when a word was waiting for
``ro_ready_i``. A record being sent is cut off without its trailer, and the next word
with ``ro_valid_o`` high after the reset is a header with ``ro_first_o``, so the
receiver resynchronizes on it and discards the partial record. The rule that
``ro_valid_o`` stays high with the same word until it is transferred does not hold
across a readout recovery, as across a hard reset. No entry is in use from the first
reset cycle until an accept takes one after the reset, so throttle is low meanwhile.
A grid recovery never resets the readout.

I2C recovery
~~~~~~~~~~~~

An I2C recovery resets the target's state machine, synchronizers and filter, so SDA is
released. The transfer in progress is lost. Bytes already written stay written, and a
staged low byte stays staged. A data byte is written at the falling SCL edge that
ends its eighth bit, so a byte whose acknowledge the reset cuts off is written, and a byte cut off
earlier is not. The target answers the next START.

Slow control
------------

I2C
~~~

The block is an I2C target with the 7-bit address {4'b1001, ``i2c_addr_i``}. It
supports standard mode, fast mode and fast-mode plus up to 1 Mbit/s and never
stretches the clock. SCL and SDA are synchronized and filtered, and pulses shorter
than 50 ns are ignored. A START or STOP is taken only when filtered SCL is high in
the sample before the SDA edge and in the three samples after it, so an SDA change
with zero hold time after the falling edge of SCL never forms one.

A write transfer is START, address with R/W = 0, the register pointer, then data
bytes. A read transfer is START, address with R/W = 1, then data bytes from the
current pointer until the controller answers a byte with NACK. A repeated START may
join a pointer write to a read. The target acknowledges its address and every
written byte, and ignores transfers for other addresses. The pointer increments
after every data byte, written or read, and wraps from 8'hFF to 8'h00, except that
the high byte of PARAM_DATA returns it to the low byte. The register file takes a
written byte 8 to 10 cycles after the falling SCL edge that ends its eighth bit. A
glitch on that edge delays the take, because the filter restarts its count.

Registers wider than 8 bits occupy two addresses, low byte first, except the
histogram registers HIST_BIN0 to HIST_EXCLUDED, which occupy four. Writing the low
byte stages it, and writing the high byte writes the whole register. Reading the low
byte latches the whole register into a snapshot, from which the higher bytes are then
read. One staging byte and one three-byte snapshot serve all wide registers, so a
higher byte must follow its own low byte. A refused wide write is counted once, at its high
byte. Unmapped addresses read as 0 and ignore writes. CTRL bit 0 reads back the
RUN request, and STATUS bit 1 shows the state.

Register map
~~~~~~~~~~~~

Settings (ANOMALY_MODE, LATENCY to PERIOD_LEN, DEC_DENSE_SHIFT, DEC_CONV_SHIFT,
SHAPE, DEAD_MASK0 to DEAD_MASK7, HIST_SETUP, WATCHDOG bits 4:0 and TRIG_PAYLOAD) can be
written only in the configuration state. HIST_CTRL is a command, not a setting, and is taken in both
states.
A write in the run state is refused, counted in REFUSED_WRITES and sets the REFUSED flag. A LATENCY write outside
32 to 250 is refused in every state, counted in REFUSED_WRITES, and sets both REFUSED
and LATENCY_REFUSED. A SHAPE write in the configuration state is refused as a whole
when any of these holds:

- CONV_STRIDE is 0 and CONV_FILTERS is above 1 (stride 1 with more than two
  filters);
- LATENT_BITS is 5, 6 or 7;
- K x W exceeds the latent field, 96 bits with LINK_HALF 0 or 32 bits with
  LINK_HALF 1 (`Latent width and link`_).

SHAPE then keeps its value, REFUSED_WRITES counts the write once whatever the
number of causes, and both REFUSED and SHAPE_REFUSED are set. A SHAPE write in the
run state is refused like any setting and sets REFUSED alone, whatever its value.
A SHAPE value with bits 15:11 all set, which earlier register maps took with those
bits ignored, is now refused for its LATENT_BITS of 7.

A TRIG_PAYLOAD write in the configuration state is refused when bits 1:0 of the
value are 3. TRIG_PAYLOAD then keeps its value, REFUSED_WRITES counts the write and
REFUSED is set. Bits 7:2 are ignored on write and read as 0. A write of 0xFF, which
the previous register map took as 1, is now refused.

=======  ================  ======  =======  ==============================================
Address  Name              Access  Reset    Contents
=======  ================  ======  =======  ==============================================
0x00     ID                RO      0xB2     block identifier
0x01     VERSION           RO      0x09     register map version
0x02     CTRL              RW      0x00     bit 0 RUN (request the run state when 1,
                                            return to configuration when 0); bit 1
                                            CLEAR, write 1 to clear all event counters,
                                            reads 0
0x03     STATUS            RO      0x00     bit 0 locked, bit 1 run state, bit 2 run
                                            request pending, bit 3 throttle, bit 4
                                            trigger training (the frame of the last
                                            cycle-30 request is a training frame),
                                            bit 5 weight store busy (a load, readback
                                            or priority scrub waiting or in flight in
                                            either store), bit 6 decoder enabled, bit 7
                                            DEC_SWEPT (see `Decoder enable`_)
0x04     STICKY0           W1C     0x00     sticky flags 7:0
0x05     STICKY1           W1C     0x00     sticky flags 15:8
0x06     ANOMALY_MODE      RW      0x00     bits 1:0 mode of anomaly bit 0, bits 3:2
                                            mode of anomaly bit 1
0x07     STICKY2           W1C     0x00     sticky flags 23:16
0x08     LATENCY           RW      64       accept latency L in slots
0x09     ACT_SHIFT         RW      8        bits 4:0
0x0A     CONV_SHIFT        RW      8        bits 4:0
0x0B     DENSE_SHIFT       RW      10       bits 4:0
0x0C     ESUM_SHIFT        RW      12       bits 3:0
0x0D     ALIGN_LEN         RW      4        alignment frames per training
0x0E     PRBS_LEN          RW      16       16 bits, PRBS frames per training
0x10     PERIOD_LEN        RW      0xFFF    12 bits, last crossing number of a period
0x12     DEC_DENSE_SHIFT   RW      6        bits 4:0
0x13     DEC_CONV_SHIFT    RW      8        bits 4:0
0x14     PARAM_ADDR        RW      0        13 bits, parameter address, bit 12
                                            selects the decoder's store
0x16     PARAM_DATA        RW      0        16 bits, load on write, readback on read
0x18     PARAM_STATUS      RO      0x00     bit 0 last readback uncorrectable, bit 1
                                            readback register valid
0x1A     BAD_ADDR          RO      0        bits 11:0 last uncorrectable golden
                                            address, bit 15 valid
0x1C     SNAP_CROSSING     RO      0        12 bits, crossing number at the snapshot
0x1E     SNAP_PERIOD       RO      0        16 bits, period number at the snapshot
0x20     counters          RO      0        counters 0 to 21 of 16 bits, counter i
                                            at 0x20+2i
0x50     DEC_BAD_ADDR      RO      0        bits 12:0 last uncorrectable golden
                                            decoder address (4,096 to 6,348), bit 15
                                            valid
0x52     SHAPE             RW      0x07FF   15 bits, layer shape and trigger format
                                            (see `Layer shape`_)
0x54     DEAD_MASK0 to     RW      0x00     one register per grid row k at 0x54+k, bit j
         DEAD_MASK7                         masks column j (see `Dead-channel mask`_)
0x5C     counters          RO      0        counters 22 to 24 of 16 bits, counter i
                                            at 0x5C+2(i-22)
0x62     HIST_SETUP        RW      0x40     bit 0 HIST_SOURCE, bits 5:1 HIST_SHIFT, bit
                                            6 HIST_SNAPSHOT (see `Setting and bins`_)
0x63     HIST_CTRL         WO      0x00     bit 0 SWAP, write 1 to swap the histogram
                                            banks at the next slot boundary, reads 0
0x64     HIST_LAST_SETUP   RO      0x00     setting with which the frozen bank counted
0x65     STICKY3           W1C     0x00     sticky flags 25:24 in bits 1:0
0x66     HIST_LAST_CROSS   RO      0        12 bits, crossing number of the last swap's
                                            slot (HIST_LAST_CROSSING)
0x68     HIST_LAST_PERIOD  RO      0        16 bits, period number of the last swap's
                                            slot
0x6A     counters          RO      0        counters 25 and 26 of 16 bits, counter i
                                            at 0x6A+2(i-25)
0x6E     WATCHDOG          RW      0x1F     bits 4:0 monitor enables, bit 5
                                            TAG_UNSYNC, bit 6 RESTORING, bits 6:5 read
                                            only (see `Watchdog register`_)
0x6F     HIST_SEQ          RO      0x00     number of swaps since reset, modulo 256
0x70     HIST_BIN0 to      RO      0        32 bits each, bin i of the frozen bank at
         HIST_BIN31                         0x70+4i (see `Reading the histogram`_)
0xF0     HIST_EXCLUDED     RO      0        32 bits, EXCLUDED of the frozen bank
0xF4     TRIG_PAYLOAD      RW      0x00     bits 1:0, 0 the latents, 1 the best-choice
                                            list, 2 the super cells, 3 refused (see
                                            `Best-choice payload`_ and
                                            `Super-cell payload`_)
=======  ================  ======  =======  ==============================================

Fields not listed read as 0. Writes of read-only registers are ignored and not
counted.

States
~~~~~~

The block is in the configuration state after a hard reset. Writing CTRL with RUN
set requests the run state, which is entered once neither weight store has a load or
priority scrub waiting and, while the decoder is enabled, DEC_SWEPT is set. When
nothing waits, it begins one cycle after the register file takes the CTRL write.
STATUS shows the request pending until then. Writing CTRL with RUN clear returns to the configuration state at once and cancels a pending
request.

In the configuration state loads and settings are accepted, golden single-bit
errors are corrected but not written back, and every trigger frame of a slot in
flight during any cycle of the configuration state is marked suspect. A slot is in
flight from its phase 0 to cycle 30. In the run state loads and setting writes are
refused and corrected golden words are written back.

Flags and counters
------------------

Frame flags
~~~~~~~~~~~

The suspect bit of a data frame is set when a working word used for the slot fails
parity, when a datapath register holding the slot's data fails parity, or when the
block is in the configuration state in any cycle while the slot is in flight. The
raw-suspect bit of a record is set when a pedestal, gain or zero-suppression word
used for the slot fails parity, when a capture register holding the slot fails
parity, or when the block is in the configuration state in any cycle from the
slot's phase 0 to cycle 8.

While TRIG_PAYLOAD selects the best-choice list, the suspect bit is also set when a
register of the best-choice unit fails parity while it holds the slot's energies,
codes or list. While it selects the super cells, the suspect bit is also set when a
register of the super-cell unit fails parity while it holds the slot's energies, half cells,
cells or field. The registers of a unit whose payload is not
selected set nothing.

While the decoder is enabled, the suspect bit is also set when a decoder word used
for the slot fails parity (EW, EB, TW, TB or RTHR), when a decoder datapath register
holding the slot's data fails parity, including the registers that carry its
activations to the error stage, or when a decoder local select copy is in error. While
it is disabled, nothing in the decoder sets the suspect bit.

Event counters
~~~~~~~~~~~~~~

Each counter is 16 bits, saturates at 65,535, counts at most one event per cycle,
and is cleared by a hard reset and by CTRL.CLEAR. A clear in the same cycle as an
event wins. A counter and its sticky flag show an event at most 48 cycles after it,
except where a count waits for the readout. BUFFER_CORRECTED and BUFFER_UNCORRECTABLE
count a record when its trailer is loaded for output, which ``ro_ready_i`` can delay
without limit. LOST_RECORDS counts the records owed at a readout recovery one per
cycle from the first cycle after the reset, so the last of them can be later, and
its sticky flag follows the first.

=====  ======================  ===========================================================
Index  Counter                 Counts
=====  ======================  ===========================================================
0      TMR_CORRECTED           cycles with a mismatch in any triplicated register
1      GOLDEN_CORRECTED        golden reads with a single-bit error
2      GOLDEN_UNCORRECTABLE    golden reads with an uncorrectable error
3      BUFFER_CORRECTED        data records with a corrected data or metadata codeword
4      BUFFER_UNCORRECTABLE    data records with an uncorrectable data or metadata word
5      PARITY_HITS             cycles with a parity hit in an encoder working word, a
                               datapath register outside the decoder, a local select
                               copy outside the decoder, or the encoder's store; a hit
                               in the best-choice or super-cell unit counts only in a
                               cycle in which the encoder's copy of TRIG_PAYLOAD
                               selects that unit's payload
6      SUSPECT_FRAMES          data frames sent with suspect set (a frame replaced by a
                               training frame is not counted)
7      FC_CORRECTED            fast-command bytes with a corrected single error
8      FC_UNCORRECTABLE        fast-command bytes with a double error
9      FC_UNASSIGNED           fast-command bytes with an unassigned code
10     FC_REPLACED             fast-command bytes after the first in a slot
11     FC_PRELOCK              fast-command bytes before lock
12     FRAMING_ERRORS          slots without a frame after lock
13     REFUSED_WRITES          refused loads and register writes
14     DROPPED_ACCEPTS         accepts dropped with a full derandomizer
15     LOST_RECORDS            drops beyond the per-entry count, records owed at a
                               readout recovery
16     LINK_RESETS             link-reset commands acted on
17     TRAINING_FRAMES         trigger frames replaced by training frames
18     ACCEPTS                 accepts acted on
19     DEC_GOLDEN_CORRECTED    decoder golden reads with a single-bit error
20     DEC_GOLDEN_UNCORRECT..  decoder golden reads with an uncorrectable error
                               (DEC_GOLDEN_UNCORRECTABLE)
21     DEC_PARITY_HITS         cycles with a parity hit in a decoder working word, a
                               decoder datapath register, a decoder local select copy
                               or the decoder's store
22     HIST_CORRECTED          histogram updates that corrected a single-bit error
23     HIST_UNCORRECTABLE      histogram words marked uncorrectable by an update
24     HIST_PARITY_HITS        frames excluded for a parity hit in a histogram bin
                               register
25     SEFI_RECOVERIES         grid, store and readout recoveries started by the
                               watchdog
26     I2C_TIMEOUTS            I2C target recoveries started by the watchdog
=====  ======================  ===========================================================

Counters 19 to 21 count only while the decoder is enabled. TMR_CORRECTED counts
mismatches of the decoder's triplicated registers in every state. A parity hit of the
decoder's dense layer, or of an activation word read by the error stage, counts one
cycle after the use, so it can share its cycle with a hit of another decoder unit.

Sticky flags
~~~~~~~~~~~~

A flag is set with its event and cleared by writing 1 to its bit. A set in the same
cycle as the clear wins.

===  =======================  ==========================================
Bit  Flag                     Set by
===  =======================  ==========================================
0    TMR                      TMR_CORRECTED events
1    GOLDEN_CORRECTED         GOLDEN_CORRECTED events
2    GOLDEN_UNCORRECTABLE     GOLDEN_UNCORRECTABLE events
3    BUFFER_CORRECTED         BUFFER_CORRECTED events
4    BUFFER_UNCORRECTABLE     BUFFER_UNCORRECTABLE events
5    PARITY                   PARITY_HITS events
6    SUSPECT                  SUSPECT_FRAMES events
7    FC_CORRECTED             FC_CORRECTED events
8    FC_ERROR                 FC_UNCORRECTABLE, FC_UNASSIGNED, FC_REPLACED
                              and FC_PRELOCK events
9    FRAMING                  FRAMING_ERRORS events
10   REFUSED                  REFUSED_WRITES events
11   LATENCY_REFUSED          a LATENCY write outside 32 to 250
12   DROP                     DROPPED_ACCEPTS events
13   LOST                     LOST_RECORDS events
14   DEC_GOLDEN_CORRECTED     DEC_GOLDEN_CORRECTED events
15   DEC_GOLDEN_UNCORRECT.    DEC_GOLDEN_UNCORRECTABLE events
16   DEC_PARITY               DEC_PARITY_HITS events
17   SHAPE_REFUSED            a SHAPE write refused for its value in the
                              configuration state
18   HIST_CORRECTED           HIST_CORRECTED events
19   HIST_UNCORRECTABLE       HIST_UNCORRECTABLE events
20   HIST_PARITY              HIST_PARITY_HITS events
21   WD_FRAME                 a trip of the FRAME monitor
22   WD_LOCK                  a trip of the LOCK monitor
23   WD_SCRUB                 a trip of the SCRUB monitor, either store
24   WD_READOUT               a trip of the READOUT monitor
25   WD_I2C                   a trip of the I2C monitor
===  =======================  ==========================================

Errors
~~~~~~

====================================  =====================================================
Error                                 Outcome
====================================  =====================================================
fast-command single error             corrected, acted on, FC_CORRECTED
fast-command double error             discarded, FC_UNCORRECTABLE, FC_ERROR
unassigned code                       ignored, FC_UNASSIGNED, FC_ERROR
second byte in a slot                 replaces the first, FC_REPLACED, FC_ERROR
byte before lock                      discarded, FC_PRELOCK, FC_ERROR
framing error                         idle trigger frame, empty row, FRAMING_ERRORS
working-word parity hit               slot suspect (raw suspect for capture words), word
                                      scrubbed first, PARITY_HITS
datapath register parity hit          slot suspect or record trailer bit 28, PARITY_HITS
local select copy in error            slot suspect, PARITY_HITS (dense row select); a
                                      weight-store mark copy drops its write or report
store write register parity hit       PARITY_HITS, the word is written as held, so a
                                      flipped data or parity bit fails parity at use
trigger frame word register upset     the four frame-word registers are triplicated, so
                                      a single upset is outvoted, TMR_CORRECTED, and the
                                      frame is sent unchanged with a good CRC-8
golden single error                   corrected in the working copy, written back in run
                                      state, GOLDEN_CORRECTED
golden double error                   working word left as it is, BAD_ADDR,
                                      GOLDEN_UNCORRECTABLE
buffer or derandomizer single error   corrected at the serializer, trailer bit 29,
                                      BUFFER_CORRECTED
buffer or derandomizer double error   sent as read, trailer bit 31 or 30,
                                      BUFFER_UNCORRECTABLE
refused load or setting               no change, REFUSED_WRITES, REFUSED
LATENCY outside 32 to 250             no change, REFUSED_WRITES, REFUSED, LATENCY_REFUSED
SHAPE with stride 1 and over two      no change, REFUSED_WRITES, REFUSED, SHAPE_REFUSED
filters, LATENT_BITS 5 to 7, or more
latent bits than the link's field,
in the configuration state
best-choice or super-cell register    its payload selected: slot suspect, PARITY_HITS,
parity hit                            PARITY; another payload selected: nothing
parity hit in a word the shape does   none, the word is not checked
not read
full derandomizer                     accept dropped, empty record, DROPPED_ACCEPTS, DROP
drop count beyond 65,535              no record, LOST_RECORDS, LOST
decoder word, datapath register or    decoder enabled: slot suspect, word scrubbed first
select parity hit                     in the decoder's store, DEC_PARITY_HITS, DEC_PARITY;
                                      decoder disabled: nothing
decoder golden single error           decoder enabled: as for the encoder's store, with
                                      DEC_GOLDEN_CORRECTED; disabled: not read
decoder golden double error           decoder enabled: working word left as it is,
                                      DEC_BAD_ADDR, DEC_GOLDEN_UNCORRECTABLE; disabled:
                                      not read
histogram word single error           corrected by the next update of the word,
                                      HIST_CORRECTED; read corrected by the host,
                                      nothing counted
histogram word double error           marked by the next update, frame lost,
                                      HIST_UNCORRECTABLE, later frames of the bin in
                                      EXCLUDED; bit 31 on a host read
histogram bin register parity hit     frame in EXCLUDED, HIST_PARITY_HITS, HIST_PARITY;
                                      no suspect bit, PARITY_HITS unchanged
trigger word 0 out of place, or a     grid recovery, SEFI_RECOVERIES, WD_FRAME
frame sent as an idle frame
64 slots of framing errors with       grid recovery, SEFI_RECOVERIES, WD_LOCK
front-end words
no sweep round in 5,120 cycles        recovery of that store, SEFI_RECOVERIES, WD_SCRUB
entry in use and ``ro_valid_o`` low   readout recovery, SEFI_RECOVERIES, WD_READOUT,
for 1,024 cycles                      owed records in LOST_RECORDS
SDA held low for 2^21 cycles          I2C target recovery, I2C_TIMEOUTS, WD_I2C
====================================  =====================================================

Where requests meet
-------------------

===============================================  =============================================
Requests                                         Outcome
===============================================  =============================================
scrub write and datapath read of the same        the datapath reads the old value in that
working word in one cycle                        cycle
load and a sweep read of the same word in        the sweep writes the old value to the working
flight                                           copy, then the load's priority scrub writes
                                                 the new one; an uncorrectable result of the
                                                 old read is discarded and does not mark the
                                                 word bad
load and a queued or in-flight write-back of     the write-back is cancelled
the same word
load and a priority scrub of the same word       the load's own scrub is never dropped
load, readback, write-back, priority scrub       the SRAM port serves them in that order of
and sweep in one cycle                           priority
accept and the rewrite of its target row         cannot meet, the copy ends at least 20
                                                 cycles before the row is rewritten
copy into an entry and the serializer            the entry's record starts only after all of
                                                 its rows are written
drop and allocation in one cycle                 each accept is either stored or dropped in
                                                 its decision cycle
free of an entry and an accept decision in       the entry is still in use in the cycle of
one cycle                                        its last data word
fast command and slot boundary                   a byte in phase 3 of slot s acts at s+1, a
                                                 byte in phase 0 of slot s+1 acts at s+2
counter event and CTRL.CLEAR                     the clear wins
sticky set and write-1-to-clear                  the set wins
run request and a load or setting in the same    a load written before the request is taken
transfer                                         first, in the configuration state, and a load
                                                 or setting written after it is refused once
                                                 the run state is in force
events of both stores in one cycle               each store counts and logs its own, so
                                                 nothing is merged
ANOMALY_MODE write and a run request             the request waits for DEC_SWEPT while the
                                                 decoder is enabled
SHAPE write and a frame in flight                the frame keeps the format that SHAPE held in
                                                 cycle 29 of its slot for all four words, and
                                                 is suspect
TRIG_PAYLOAD write and a frame in flight         the frame is suspect; its field is selected
                                                 by the value in cycle 17 and packed by the
                                                 value in cycle 29 of its slot
channels with equal codes                        the lower channel number comes first, also
                                                 across the four words of a frame
LINK_HALF write and a frame in flight with the   the frame is suspect; its cells or codes are
super cells                                      formed by the value in cycle 5 and packed by
                                                 the value in cycle 29 of its slot
channels of a super cell with equal energies     the lower position is the peak, also across
                                                 the two words of the cell
histogram swap and an update in flight           the update writes the bank it read, which
                                                 is now frozen, by phase 3 of the swap's slot
snapshot swap, host swap and a setting change    one swap, HIST_SEQ increments once
before one slot boundary
histogram swaps in consecutive slots             each swaps, clears and latches
host read of a histogram word and a swap         the word comes from the bank frozen when its
                                                 first byte is read, and HIST_SEQ shows the
                                                 swap
HIST_SETUP write and frames in flight            every frame in flight is suspect, so it is
                                                 counted in EXCLUDED of the bank active in its
                                                 cycle 30
trips of two monitors                            one recovery at a time, in the order grid,
                                                 encoder store, decoder store, readout; the
                                                 I2C recovery runs on its own
store recovery and a load                        the load waits until the store takes it
store recovery and a run request                 the run state waits until no enabled store is
                                                 restoring
readout recovery and an accept                   the accept takes its event number and its
                                                 record is counted in LOST_RECORDS
grid recovery and a copy into an entry           the entry sends a no-data record
grid recovery and a histogram read               the read is not disturbed, the banks, marks
                                                 and HIST_SEQ keep their values
grid recovery, crossing-counter reset and a      TAG_UNSYNC clears at the slot at which the
period reset                                     later of the two resets acts
===============================================  =============================================

Resets
------

Hard reset
~~~~~~~~~~

``rst_ni`` low resets all control state asynchronously, except the logic that
drives the golden SRAM, which first deselects the SRAM on a clock edge so that a
reset can never corrupt a golden word. The datapath pipeline registers of the
encoder, the decoder and the serializer, the working parameter words, the latency
buffer and the derandomizer data are not reset. A write of a working word that the
weight store has already sent when ``rst_ni`` falls completes whole, and no working
word takes another word's value. The trigger frame-word registers
are triplicated with the control state and are reset with it. The golden copies keep
their contents. A load that the weight store has not yet moved into its port register
when ``rst_ni`` falls is lost whole, and the host loads that word again. ``rst_ni``
must stay low for at least two cycles of ``clk_i``, because the weight stores see it
only on clock edges.

While ``rst_ni`` is low and until the block leaves reset, ``trig_valid_o``,
``ro_valid_o``, ``cal_pulse_o`` and ``sda_oe_o`` are low and no input is taken.
Let E be the first rising edge of ``clk_i`` at which ``rst_ni`` is sampled high. The
block leaves reset at edge E+1, and the inputs are first taken at edge E+2, so a
frame word, fast command or ``ro_ready_i`` in the cycle that ends with edge E+2 is
the first one seen. The I2C target is then idle and answers the first START after
it. A record being sent when the reset arrives is cut off. After the reset the grid
locks again, the crossing, period and event numbers start from 0, registers take
their reset values, and the block is in the configuration state. Within one scrub
round the working copy holds the golden words again. SHAPE is back at the full
link and six-bit latents, so a half-link module needs the set-up of
`Set-up of a half-link module`_ again. TRIG_PAYLOAD is back at the latents. The
histogram starts as after a reset (`Banks and swaps`_).

A hard reset also resets the watchdog, which no recovery does. WATCHDOG returns to
0x1F with TAG_UNSYNC and RESTORING clear, so every monitor is enabled from the first
cycle after the reset.

Command resets
~~~~~~~~~~~~~~

A crossing-counter reset sets only the crossing number, and a period reset only the
period number. A link reset restarts trigger-link training only. None of them
drops a frame, touches the latency buffer or the readout, or changes any register.
