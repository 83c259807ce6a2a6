Delano-DBF microarchitecture
============================

The block is one clock domain and one streaming pipeline. Every cycle after reset carries
one sample slot through every unit on the main path, and no unit on that path applies
backpressure. Flow control exists only at the element lanes, the beam outputs and the two
firmware ports. This document describes the units and what passes between them. What is
seen at the ports is specified in the interface specification.

.. code-block:: text

   lanes --> dln_ingress --> dln_afb --> dln_comb --> dln_canc --> dln_sfb --> beams
                 ^ cal, mask                 ^ weights     ^ canceller weights
                 |                           |             |
   APB, AXI --> dln_wbank (registers, loader, weight banks, commits)

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Latency budget (cycles)
   * - ``dln_ingress``
     - Deskew FIFOs, alignment, sample-time counter, gap and link-drop detection,
       calibration multiply, element mask
     - 16
   * - ``dln_afb``
     - Polyphase analysis with the 256-tap prototype and a 32-point FFT, two subbands per
       element per cycle
     - 56
   * - ``dln_comb``
     - User and auxiliary beam sums, weight bank switch on the frame tag
     - 16
   * - ``dln_canc``
     - ``main - w^H aux`` per user beam and lane, canceller weight banks
     - 16
   * - ``dln_sfb``
     - 32-point inverse FFT, synthesis polyphase, overlap-add, block delivery and skid
       buffer
     - 60
   * - ``dln_wbank``
     - APB register file, AXI loader with burst buffer, weight and calibration banks,
       commit controller, post-reset clearing sweep
     - none

The internal stream
-------------------

Each unit passes its data together with a ``dln_side_t`` sideband that describes the
frame the data belongs to.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``slot``
     - Position in the frame, 0 to 15. Slot 0 starts a frame.
   * - ``tag``
     - Sample time of the first sample of the frame
   * - ``gen``
     - Alignment generation of the frame
   * - ``valid``
     - The frame's samples came from aligned lanes

``tag``, ``gen`` and ``valid`` are constant over a frame. Frames are 16 cycles long,
except that the ingress cuts short the invalid frame in progress at a release and starts
frame ``SYNC_TIME`` at slot 0. Every unit therefore starts a frame on the ``slot`` it
receives and must compute a valid frame correctly whatever preceded it. No unit derives a
time from a free-running counter.

Fill frames (between a sync pulse and the next release) have ``valid`` low, keep the old
generation and continue its tags. Before the first release frames have ``valid`` low and
generation 0.

At the ingress output, lane ``e`` of a cycle is the calibrated, masked sample of element
``e`` with time ``tag + slot``. At the analysis bank output, lane ``l`` of element ``e`` in
slot ``s`` is subband ``dln_subband(s, l)`` of the frame with tag ``tag``. That frame's
analysis uses the 256 samples ending with the last sample of input frame ``tag``, and the
sideband is that input frame's sideband. The beamformer, canceller and synthesis bank keep
this order. User beam data also carries the beam's weight epoch, constant over a frame.

Weight tables
-------------

Each beam's weights are held in two RAMs of 32 words, one per lane. A word holds one
subband's weights for every element (``32 x N_ELEM`` bits, 1,024 in the large build and 256
in the small build). The word address is ``{bank, slot}``, so the two banks sit in one 1R1W
RAM and the bank bit is the address MSB. The beamformer drives the read slot and one bank
bit per user beam and one for the auxiliary set, and the read data comes back one cycle
later, registered in the RAM. The loader writes only the shadow bank, the inverse of the
bank bit the beamformer is using. Because a burst is refused for a target with a pending
commit and a commit is refused for a target with an open burst, the two never meet on a
word. After reset the clearing sweep writes zero to one address of every table RAM per
cycle, both banks in 32 cycles.

Every table RAM is larger than the 4,096 bits up to which the RAM wrapper keeps an array in
flops, so in synthesis it is tiled from the platform's 1R1W register-file macros (23 macros
of 32 x 46 bits per RAM in the large build, 6 in the small build). A 128-bit loader beat
covers four elements of a word and is written through the per-bit write mask, which leaves
the other elements of the word as they were. Beats are never paired into whole words,
because a burst can be a single beat or start and end in the middle of a word, and the read
port is busy every cycle, so a read-merge-write is not possible.

Commits
-------

The commit controller in ``dln_wbank`` keeps one pending entry per accepted request and
exports, for every target, a ``dln_pend_t`` with the entry's time, generation and epoch.
The ingress applies calibration and mask entries on the sample whose time equals the
entry time, and the beamformer applies weight entries at slot 0 of the frame whose tag and
generation match. Each reports the application with a one-cycle pulse, and the controller
retires the entry once every target has reported.

The ingress exports the time base (``running``, ``gen`` and the time of the sample popped
in the current cycle) and pulses at each sync pulse and release, which the controller
uses for its checks and for the re-sync cancellations.
