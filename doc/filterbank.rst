Filter banks
============

Both filter banks use one 256-tap real, linear-phase prototype ``h[n]`` for 32 subbands
at a hop of 16 samples (2x oversampling). The same ``h`` is used for analysis and
synthesis, so the prototype is designed for near-perfect reconstruction on its own.

Prototype
---------

The design starts from a square-root raised cosine with roll-off 1 and a symbol period of
32 samples, windowed by a Kaiser window (beta 4). A least-squares fit then adjusts the 128
free taps of the symmetric response. It minimizes the error of every polyphase product
that sets the overall response of analysis followed by synthesis, together with the
response above pi/16, where every subband image must be small. The result is normalized
to ``sum(h) = 1`` and stored as ``round(h[n] * 2^19)`` in 16-bit words. The table is the
only generated RTL.

Distortion is the largest deviation of the overall transfer function from unity, and
aliasing is the largest aliasing transfer function. Both are taken for analysis followed
by synthesis with the stored table and ``G_A * G_S = 16``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Stored table
     - Target
   * - Distortion
     - -92.1 dB
     - below -65 dB
   * - Aliasing
     - -88.7 dB
     - below -65 dB
   * - Largest response above pi/16
     - -86.8 dB
     -
   * - Coefficient width, fraction bits
     - 16, 19
     -
   * - Largest coefficient
     - 18903
     -
   * - ``sum(h)`` of the stored table
     - 524284 / 2^19
     -
   * - ``sum(|h|)``
     - 1.305
     -

Scaling
-------

The analysis scaling is ``G_A = 1``. Because ``sum(h) = 1``, a complex tone of amplitude
``A`` at a subband centre gives subband samples of magnitude ``A``, so a full-scale tone
stays near full scale. A white input of power ``P`` gives about ``P / 32`` in each
subband, 15 dB lower. For unity gain from input to output the synthesis scaling is then
``G_S = 16``.

Analysis bank
-------------

``dln_afb`` keeps the last 16 frames of every element in 16 frame buffers of 16 words. A
frame with tag ``16 m`` is written to buffer ``m mod 16`` (tag bits 7:4) at the address of
its slot, with the samples of all elements side by side in one word. In the cycle after
slot ``j`` is written, every buffer is read at address ``j``. The buffer that holds the
frame ``d`` frames older than the current one supplies ``x[t_m - n]`` with
``n = 16 d + 15 - j``, so its tap is ``h[16 d + 15 - j]``. Each cycle therefore gives 16
products per element. The products from even-numbered buffers sum to FFT input ``u[j]``
and those from odd-numbered buffers to ``u[j + 16]``.

Buffers ``b`` and ``b + 8`` share the words of one RAM, with buffer ``b`` in the lower
half. A write sets the write mask of its own half only, and one read address serves
both. The eight RAMs of 16 words by ``64 N_ELEM`` bits are therefore large enough for
register-file macros in both builds. Both buffers of a RAM have the same parity, so each
RAM feeds one branch half.

Because the buffer index follows the sample time, the sum from a buffer always lands on
the FFT input ``t mod 32`` of its samples. This is the 2x-oversampling circular shift, and
it needs no multiplexer. Note also that a frame is computed from its own samples as they
arrive, so its result never depends on the length of the frame after it.

Each buffer has a flag that is set when the buffer is written on the current timeline.
Every flag clears at reset and whenever the input generation changes, except the flag of
the buffer that takes the new frame. The flags are sampled with the read address, and a
buffer whose flag is clear reads as zero at the branch multipliers. The first 15 frames of
a timeline therefore see zeros where the buffers still hold the previous timeline or their
contents from before a reset.

The 32-point FFT is a radix-2 decimation-in-frequency pipeline with two paths and delay
commutators of 8, 4, 2 and 1 words. It takes ``u[j]`` and ``u[j + 16]`` in slot ``j`` and
gives subbands ``bitrev4(s)`` and ``16 + bitrev4(s)`` in slot ``s``, which is the slot
order of the internal stream, without a reorder buffer. The commutators and twiddles are
steered by the slot of the data they hold, so a frame that was cut short is flushed by the
next one without affecting it.

The output is rounded to nearest (half up) and saturated to 16 bits. The sideband of each
output frame is the input sideband of the same frame, delayed by the latency.

.. list-table::
   :header-rows: 1

   * - Point
     - Word (bits per part)
     - Fraction bits
   * - Products and branch sums
     - 32
     - 19
   * - Stage 1 multiplier input
     - 18
     - 5
   * - Stage 2 input, stage 2 multiplier input
     - 17, 18
     - 4
   * - Stage 3 input, stage 3 multiplier input
     - 17, 18
     - 3
   * - Stage 4 and 5 outputs
     - 19, 20
     - 3
   * - Output
     - 16
     - 0

Each stage word holds the largest partial sum that a full-scale input can produce with the
stored prototype, so only the output saturates. Elaboration stops with an error if a new
table would break this.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Latency, input slot to output slot
     - 37 cycles
   * - Multipliers per element
     - 32 (16 x 16) for the branches, 12 (18 x 16) for the twiddles
   * - History
     - 8 RAMs of 16 words by ``64 N_ELEM`` bits, two frames to a word

Results
-------

The unit test (``make unit-afb``) drives 32 elements with wideband noise, tones and
full-scale patterns through four timelines. Three of them end in a sync with a cut-short
fill frame, one ends in a reset in mid-traffic, and the first follows invalid frames of
which the last is cut short. The first timeline starts over RAMs that hold their power-up
contents and one invalid frame, and the others start over the previous timeline's samples.
The test compares every subband sample of every valid frame that leaves the bank before
the reset against a float model of the analysis formula of the interface specification,
with zero samples before each timeline's first sample. A bound checker also asserts that
a valid frame is never given a history word written with another generation.
``make unit-afb_small`` runs the same test with the small build's 8 elements (4 wideband,
2 tone and 2 full-scale elements).

.. list-table::
   :header-rows: 1

   * - Measure
     - Large build
     - Small build
     - Bound
   * - Error power of the wideband elements (-12 dBFS per part) below their subband power
     - 72.0 dB
     - 72.1 dB
     - at least 70 dB
   * - Largest error of any part, tones and saturated samples included
     - 1.18 LSB
     - 1.22 LSB
     - 3 LSB
   * - Largest error of any part in the first 16 frames of a timeline (64 frames)
     - 1.13 LSB
     - 1.14 LSB
     - 3 LSB
   * - Largest mean error of a subband, wideband elements
     - 0.34 LSB
     - 0.35 LSB
     - 0.5 LSB

Synthesis bank
--------------

Each user beam has its own synthesis channel. It takes the 32 subband samples ``Y[k,m]`` of
a frame in the slot order of the internal stream, two per cycle, and rebuilds the beam at
the full sample rate:

.. code-block:: text

   y[tau] = G_S * sum_m h[tau + 255 - t_m] * sum_{k=0}^{31} Y[k,m] * W^(k tau)

with ``t_m = 16 m + 15`` and ``G_S`` as in Scaling. Note that the modulation uses the output
time ``tau`` itself, which is what makes a beam with pass-through weights return the element
input under its own time tag. Output block ``tau = 16 j`` to ``16 j + 15`` is complete once
synthesis frame ``j + 15`` has arrived, and its time is that frame's tag minus 240.

Inverse FFT
~~~~~~~~~~~

The slot order is the bit-reversed order of a 32-point transform, so the inverse FFT is a
radix-2 decimation in time that needs no input reordering. The first stage combines the two
lanes of a slot. Stages 2 to 5 combine slots 1, 2, 4 and 8 apart, each through a
delay-and-swap commutator followed by one butterfly per cycle. The output is in natural
order, with points ``n`` and ``n + 16`` in the ``n``-th cycle of the frame.

Number the 32 input points of a frame in arrival order, so that lane ``l`` of slot ``j`` is
position ``2 j + l``. Stage ``s`` (1 to 5) pairs position ``p`` with ``p + d``, where
``d = 2^(s-1)`` and bit ``s - 1`` of ``p`` is zero. With ``a`` the point at ``p`` and ``b``
the point at ``p + d``, each part of each result is computed as follows:

.. code-block:: text

   e  = (p mod d) * 16 / d
   q  = b * W[e]                        (exact complex product)
   t  = sat18((q + 2^13) >>> 14)
   a' = sat18(a + t)                    (to position p)
   b' = sat18(a - t)                    (to position p + d)

``W[e]`` is ``exp(j 2 pi e / 32)`` stored in Q2.14 with each part rounded to nearest, so
``W[0] = 16384`` and ``W[8] = 16384 j`` are exact. ``sat18`` clips to the 18-bit range
``-2^17`` to ``2^17 - 1``. The first stage takes the 16-bit subband samples sign-extended,
and no stage scales, so after stage 5 position ``n`` holds ``sum_k Y[k] W^(k n)`` in input
LSB unless a stage saturated. Note that the product ``t`` is clipped on its own, before the
butterfly. At ``e = 4`` or ``12`` a part of ``q`` can reach ``sqrt(2)`` times the largest
stage value, so a full-scale frame can clip a product even when no sum clips.

Polyphase filter and overlap-add
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sample ``r`` of block ``j`` takes point ``(16 j + r) mod 32`` of synthesis frames ``j`` to
``j + 15``, weighted by ``h[16 p + r]`` for the frame ``p`` frames older than frame
``j + 15``. The channel computes this in transposed form. In the ``n``-th cycle of frame
``m``, tap group ``p`` multiplies ``h[16 p + n]`` by point ``n`` or ``n + 16`` (the latter
when ``m + p`` is even) and adds the product to the partial sum that group ``p + 1`` left at
position ``n`` in frame ``m - 1``. Group 15 starts a new sum and group 0 completes sample
``n`` of block ``m - 15``. The 15 open sums of each position sit in one word of a 16-word
1R1W RAM, which is read and written every cycle. Each position is rebuilt from its own
frames only, so a block that is made from complete frames is correct whatever came before
it.

The multipliers are split into two weighting blocks of eight tap groups each
(``dln_sfb_ola_weight``), and a third block (``dln_sfb_ola_sum``) holds the partial-sum
RAM, the adders and the output rounding, so that each part can be laid out alone. Each
weighting block rounds the inverse FFT points for itself.

.. list-table:: Word widths
   :header-rows: 1

   * - Quantity
     - Bits
     - Scale
   * - Inverse FFT stages
     - 18
     - input LSB, saturating
   * - Twiddles
     - 16
     - Q2.14
   * - Points at the polyphase multipliers
     - 16
     - ``2 G_A`` input LSB, rounded and saturated
   * - Partial sums
     - 24
     - 1/64 output LSB
   * - Output samples
     - 16
     - rounded to nearest, saturated

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Inverse FFT
     - 26
   * - Polyphase filter and overlap-add
     - 4
   * - Skid buffer write, read and output register
     - 2
   * - Slot 0 of frame ``j + 15`` at the input to beat 0 of block ``j`` on the port
     - 32

With the modem ready, beat ``r`` of a block is therefore presented 32 cycles after slot
``r`` of the block's newest synthesis frame reaches the bank. After a stall the skid buffer
can hold a backlog, which adds to this latency until a gap in the stream lets the buffer
drain.

Block delivery
~~~~~~~~~~~~~~

The bank keeps a history of 17 frames (valid, generation, complete) that is shared by all
beams, and each channel keeps the epochs of the last 16 frames and the switch flags of the
last 15. A frame enters the history when it ends, which is at slot 15, or at a slot 0 that
arrives before slot 15. In the next cycle the bank classifies the block of the frame 15
entries back from the 15 newer frames, as the Block delivery rules of the interface
specification state. The block either ends a timeline or can be delivered. It is the first
block of its timeline when the frame one entry older is not a valid, complete frame of its
generation. Frames are compared in arrival order, and a frame is complete only if all 16 of
its slots arrived after reset. An incomplete frame counts as a frame of another
generation, so the frame that the ingress cuts short at a release is never part of a
delivered block.

``TRANS`` is the OR of the switch flags of the 15 newer frames. The flag travels with each
frame from the beamformer, where a commit switches the beam's own weights or the
auxiliary set, because two commits can carry the same epoch number.

Each channel takes the block's time, epoch, ``TRANS`` and first-block flag at the
classification and carries them, with the class, for 14 cycles. The block is then decided in the cycle in which the
overlap-add writes its first sample into the skid buffer, 30 cycles after slot 0 of its
newest frame reached the bank. A block whose newest frame was cut short after ``n`` slots
is decided ``15 + n`` cycles after that slot 0. It is always dropped, so only its count
moves. In that cycle the channel admits or drops the block. A drop
sets the pending ``DISC`` flag and gives one pulse on the beam's drop output one cycle
later, and an admitted block clears the flag. An admitted block has ``DISC`` set when the
flag is pending or when it is the first block of its timeline. A block that ends a timeline is always dropped. A block that can be
delivered is admitted only if, after the read of the same cycle, the skid buffer holds at
most 48 unread beats, so that its 16 beats fit in 64. The admitted block's time, epoch,
``TRANS`` and ``DISC`` are stored with it, so the 16 beats of a block carry the same
sideband and ``TIME`` counts up by one per beat.

With the modem ready, every beat is read in the cycle after it is written, so the buffer is
empty after the read in the cycle a block is decided. Each stall cycle leaves one more
beat unread. A block is therefore dropped only when the stalls since the last drop or pause
add up to more than 48 cycles, whatever the phase of the stall in the block. A dropped block
writes nothing, so the backlog and the latency then fall by 16.

Classifications can come less than 14 cycles apart when a frame is cut short, so the channel
carries every one of them in order. Only a block with a complete newest frame can be
delivered, so two such blocks are classified at least 16 cycles apart, and each channel
holds the sideband of one of them at a time.

Skid buffer
~~~~~~~~~~~

The skid buffer of each beam is a 64-beat 1R1W RAM with four block descriptors. Samples of
an admitted block are written as the overlap-add produces them, the first in the cycle of
the admission, and the output register loads the next written beat whenever it is empty or
taken. ``tvalid`` is low in reset, and a presented beat holds its data, ``tlast`` and
``tuser`` until ``tready``. Because the room for a block counts the read of the same cycle,
``tready`` reaches the admission through the read enable and one AND-OR gate.

Synthesis results
~~~~~~~~~~~~~~~~~

The unit testbench (``make unit-sfb``) drives four beams with subband samples that the
float analysis formula computes from known signals, quantized to 16 bits, and compares the
beat stream with the float synthesis formula and with the original input. The stimulus
holds a cut-short frame before the first release, three re-syncs (20, 5 and 14 fill
frames), a valid frame cut short, epoch changes, a reset in mid-traffic with a full skid
buffer, and sink phases that are always ready, ready at random in 7 cycles of 8 or in 1 of
2, and stalled for 512 cycles. ``make unit-sfb_small`` runs the same test with the small
build's 2 beams, wideband noise on one and the tones on the other.

.. list-table::
   :header-rows: 1

   * - Measure
     - Large build
     - Small build
     - Bound
   * - Error below the signal, wideband noise (-12 dBFS per part), to the float model
     - 80.7 dB
     - 80.7 dB
     - at least 60 dB
   * - Error below the signal, wideband noise, to the element input
     - 75.1 dB
     - 75.1 dB
     - at least 60 dB
   * - Error below the signal, three tones and a tone on a subband edge, to the input
     - 78.7 dB and 76.9 dB
     - 77.9 dB (both on one beam)
     - at least 60 dB
   * - Latency with the modem ready, slot 0 of the newest frame to beat 0
     - 32 cycles, the same for every block
     - 32 cycles, the same for every block
     - at most 60 cycles
   * - Blocks delivered plus blocks counted as dropped, after the reset
     - equal to the blocks the rules deliver or drop
     - equal to the blocks the rules deliver or drop
     - exact

The testbench also checks every delivered block's time, ``EPOCH``, ``TRANS`` and ``DISC``
against the rules above, and a bound checker asserts the stream master rules, the skid
buffer levels, one drop pulse per dropped block and at most one delivered block in flight
between its classification and its decision.

Because the wideband stimulus of that test stays far below full scale, the inverse FFT also
has a testbench of its own (``make unit-ifft32``). It drives ``dln_ifft32`` with 85
full-scale corner frames and 450 random frames, and compares every output part bit for bit
with a NumPy model of the stage arithmetic in Inverse FFT above. The corner frames put every
part at one limit or the other, alternate the signs by subband, by lane and by slot, and
hold a full-scale tone at every point, in phase and at 45 degrees. The random frames are
uniform over the 16-bit range (200), at the two limits only (100) and Gaussian at -24 dBFS
per part (150). The stream also holds a frame cut short after 9 slots and a reset in
mid-frame, and a frame whose points are inside at the reset is not compared. The testbench
and a bound checker also check that every point leaves 26 cycles after it entered, with its
slot and frame parity. Before the run, the model is compared with the float transform on
the frames in which nothing clips.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Bound
   * - Parts that differ from the model, of 34,112 in 533 frames
     - 0
     - 0
   * - Expected parts at the positive and at the negative limit
     - 2,410 and 2,218
     - at least one each
   * - Products past the positive limit in stages 3, 4 and 5
     - 55, 218 and 425
     - at least one in each
   * - Model error below the signal on the 154 frames without a clip, to the float transform
     - 85.8 dB (largest 2.86 LSB)
     - at least 60 dB

Regenerating the table
----------------------

Run ``make proto`` to rerun ``scripts/gen_proto.py``. It rewrites ``rtl/dln_proto_pkg.sv``,
prints the figures above for the stored table, and exits with an error if distortion or
aliasing is above -65 dB. The script is deterministic, so an unchanged script gives an
identical file. After a change, rerun the unit tests of both filter banks.
