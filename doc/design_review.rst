Design review
=============

The plan was reviewed against the requirements before design work started, by working
concrete cases through it. Each fault below was shown with a failing case, and the plan
was fixed before the RTL was written. A second review of the plan added the cases marked
R2, and a review of later changes to the plan added the cases marked LC. The last column
names the test or run that covers each case. Unit tests run with ``make unit-<unit>``, and
top-level tests with ``make top CFG=<build> TEST=<test>`` after ``make tb-<build>``. All of
them run in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - An adapt reset of a beam lands inside its 16-round capture window, so subbands
       captured before the reset are posted after it and lift the beam's zeroing.
     - high
     - A reset aborts the window in progress, the first post after a reset comes from a
       window that starts after every problem has restarted, zero flags are per subband,
       and a reset wins over a post on the same frame.
     - ``unit-qrd`` (reset in a capture window), ``unit-canc`` (zero and post on one
       frame), ``adp_reset_window``
   * - DR-2
     - Switching the auxiliary set leaves the other beams applying weights solved for the
       old auxiliary beams, for far longer than 256 updates.
     - high
     - The frame that switches the auxiliary set restarts and zeroes every user beam whose
       ``AUX_SEL`` meets the commit's ``AUX_CHANGED``. Mask and calibration commits at
       first did not restart, but a converged beam then stayed 16 to 22 dB below the
       optimum until the solver forgot the old array, so they now restart the solver and
       keep the applied weights until the first post after the restart.
     - ``unit-comb`` (change mask), ``unit-snap``, ``adp_auxswitch``, ``adp_mask``
   * - DR-3
     - A commit accepted in the middle of an AXI burst to the same beam goes live with a
       table that was never fully loaded.
     - high
     - A burst is checked at write-address acceptance and holds its target open until its
       response, and a commit naming an open target is refused with ``AXI_OPEN``.
     - ``unit-wbank``, ``ctl_axi_open``, ``ctl_race`` (commit and write address in one
       cycle)
   * - DR-4
     - A commit accepted during realignment is judged against the old counter, and an
       old-timeline frame still in flight can apply a new commit early.
     - high
     - Commits are refused from the sync pulse to the release, pending entries not yet at
       ``T`` are cancelled at the pulse, and frames and entries carry a generation.
     - ``unit-comb`` (old generation with a matching tag), ``unit-wbank``,
       ``ctl_resync``, ``ctl_race`` (commit and sync pulse in one cycle)
   * - DR-5
     - A cancel of one target splits a multi-target commit, or wins for one target after
       ``T`` and loses for another.
     - medium
     - A cancel that names any target of an entry cancels the whole entry, and loses for
       the whole entry once ``T`` is reached.
     - ``unit-wbank``, ``ctl_cancel``, ``ctl_race`` (cancels one sample before ``T`` and
       at ``T``)
   * - DR-6
     - Tagging an output block with the epoch of its newest frame names the new epoch on
       blocks made mostly from the old one.
     - medium
     - A block carries the epoch of its oldest synthesis frame and ``TRANS`` while its
       frames span two epochs.
     - ``unit-sfb``, ``ctl_repoint``
   * - DR-7
     - A re-sync silently holds back the old timeline's last blocks, and the new timeline
       starts with an unflagged jump in its tags.
     - medium
     - Every old-timeline block is delivered or counted as dropped, and the first block of
       a timeline carries ``DISC``.
     - ``unit-sfb``, ``dp_resync``
   * - DR-8
     - With 16-bit solver words at a forgetting shift of 12, a noise-subspace update rounds
       to zero and R stops adapting.
     - medium
     - R and z are 27 bits, the CORDIC datapath is wider, and the forgetting factor uses a
       second-order shift term.
     - ``unit-qrd`` (shift 12 noise-subspace diagonals)
   * - DR-9
     - The canceller reads two subbands per slot with one address but keeps a bank bit per
       subband, so after a post where one subband is held, one lane reads the wrong bank.
     - medium
     - One 1R1W RAM per beam and lane with each subband's bank bit in its address, and
       zeroing by per-subband flags at the read stage.
     - ``unit-canc`` (one lane held, the other flips)
   * - DR-10
     - A lane whose skew fills its deskew FIFO drops ``tready`` and, with push and pop at
       one per cycle, turns every later sample into a gap.
     - low
     - ``tready`` stays high when the FIFO is popped in the same cycle, and the supported
       skew (24 samples) is stated with the FIFO depth.
     - ``unit-ingress`` (skews 24 and 31), ``dp_skew``
   * - R2-1
     - Snapshots exactly 1024 cycles apart see two CW interferers 1.8 MHz apart as one
       fixed sum, so the solver cancels neither.
     - high
     - Each problem takes its snapshot from a pseudo-randomly chosen frame in every
       64-frame round, through a double-buffered snapshot store, at the same update rate.
     - ``unit-snap`` (two tones whose phase difference turns whole turns per round),
       ``adp_twotone``
   * - R2-2
     - A missing beat between a lane's marked beat and the release shifts that lane by one
       sample for good, with nothing counted.
     - high
     - From its marked beat on, a lane writes one entry per cycle, with a flagged zero for
       a missing beat, and a FIFO that fills before release restarts alignment.
     - ``unit-ingress``, ``dp_skew`` (gap before release), ``dp_align`` (a FIFO that fills
       before release)
   * - R2-3
     - A refused mask commit rewrites the mask shadow that the pending mask commit will
       load at its ``T``.
     - medium
     - The pending entry keeps a copy of the mask shadow taken at acceptance.
     - ``unit-wbank``, ``ctl_mask``
   * - R2-4
     - A sync pulse just after ``T`` cancels a commit whose calibration or mask has already
       switched at the ingress, leaving it half applied.
     - high
     - At the pulse only entries not yet at ``T`` are cancelled. The others complete on
       their own generation's frames, also when the release comes first.
     - ``unit-wbank``, ``ctl_resync``, ``ctl_resync_fast``
   * - R2-5
     - A burst with a partial strobe on a late beat has already written its earlier beats
       when it is refused, so the shadow table is a mix of two loads.
     - medium
     - The loader collects the whole burst in a 4 KiB buffer and writes the shadow bank
       only after the last beat arrived with all strobes set.
     - ``unit-wbank``, ``ctl_axi_refuse``

Later changes
-------------

Four later changes to the plan were reviewed in the same way: lane slip detection after
release, weight tables in register-file macros, a solver restart on mask and calibration
commits, and adaptation settings that take effect at a beam's restart. The cases LC-1 to
LC-5 come from that review, LC-6 from reading the RTL, which led to the fourth change,
and LC-7 from a later top-level test of the stated modem stall. The cases marked F were
found by reading the first complete RTL and its results, and F-1 to F-4 led to those
changes. F-5 and F-6 came from the layout of the small build's blocks, and F-7 to F-11
from a later reading of the RTL and the sign-off scripts against the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - LC-1
     - A re-point every 50 us restarts and zeroes every beam with a non-empty ``AUX_SEL``
       at each auxiliary switch, and a post needs a whole window well after the restart,
       so no beam ever posts.
     - high
     - An auxiliary commit carries ``AUX_CHANGED`` (reset value all ones), and only beams
       whose ``AUX_SEL`` meets it restart. The specification states the restart spacing
       (114 rounds) and what a beam keeps while restarts come faster.
     - ``unit-wbank`` (capture at acceptance), ``unit-comb`` (change mask),
       ``unit-snap`` (partial change masks), ``ctl_repoint``, ``adp_auxswitch``,
       ``adp_repoint_aux``, ``adp_fastrestart``, ``adp_soak``
   * - LC-2
     - With periodic lane marks, a one-beat gap exactly at a lane's expected mark slot
       writes a gap zero there, so the lane is reported as slipped although it is in
       time, and firmware re-syncs every beam.
     - high
     - A gap in the expected slot decides nothing. It counts a missed mark, and the next
       mark is checked. An underrun is a marked beat written late or a real unmarked beat
       in the expected slot.
     - ``unit-ingress`` (gaps at the slot), ``dp_markgap``
   * - LC-3
     - A mask applied at ``T`` reaches the beamformer in frames ``T / 16`` to
       ``T / 16 + 14`` through the analysis bank's history, so restarted problems can
       start from a snapshot with the failed element. Because skipped snapshots are not
       updates, a window can also post weights that rest on the diagonal loading alone.
     - medium
     - The restart takes effect at frame ``T / 16 + 15`` of the commit's generation, and
       snapshots of the frames between are skips. A re-sync before that frame cancels the
       restart. The solver counts the applied updates of each problem, and a subband with
       fewer than 32 is held in a post.
     - ``unit-snap`` (settling frames, restart frame, runs ended by a re-sync, other
       generations with matching tags), ``unit-qrd`` (update count), ``adp_mask``,
       ``adp_calrestart``
   * - LC-4
     - Pairing two 128-bit loader beats into one table word cannot handle a single-beat
       burst to elements 4 to 7. Waiting for a partner hangs the response, and writing
       anyway overwrites elements 0 to 3.
     - medium
     - Every beat is written through the macros' per-bit write mask, and beats are never
       paired.
     - ``unit-wbank`` (single beats, bursts inside rows), ``make ram-check``,
       ``ctl_axi_cross``
   * - LC-5
     - With a mark period of 32 and a skew of 20, a sync pulse between two lanes' copies of
       one mark releases the lanes one period apart, and every later mark lands on its
       expected slot, so nothing is reported.
     - medium
     - ``LANE_MARK_PERIOD`` acts as at least 64, more than the FIFO depth plus the largest
       skew, so the late lane's FIFO fills and alignment restarts.
     - ``unit-ingress`` (pulse between two copies of a mark), ``dp_align``
   * - LC-6
     - ``AUX_SEL`` or ``INPUT_SHIFT`` written without ``RESET`` on a converged beam. The
       canceller masked its sum with the new ``AUX_SEL`` from the next frame, so a narrower
       selection dropped a term of the converged weights at once, and the new
       ``INPUT_SHIFT`` rescaled the snapshots of every later pass, even within one update.
       Auxiliary, calibration and mask restarts were decided by the written ``AUX_SEL``.
     - medium
     - Each beam takes ``AUX_SEL`` and ``INPUT_SHIFT`` at every restart. The snapshot unit
       keeps the one copy, which scales and masks the snapshots, picks the rows of the
       back-substitution and decides the restarts. The canceller sums the posted weights
       with no mask, because they are zero outside the selection they were solved for.
     - ``unit-snap`` (settings at restarts), ``unit-canc`` (selection taken at each kind of
       restart), ``make formal`` (snap, settings in use change only at a restart pulse, to
       the values of its cycle), ``adp_auxsel_hold``, ``adp_sel_latch``
   * - LC-7
     - A modem that stalls for 34 to 48 cycles loses a block, although the specification
       allows 48. The skid buffer decided a block 14 cycles before its first beat was
       written and counted the previous block's beats, which were still to be written and
       read, as taken.
     - medium
     - The channel carries each decision to the cycle of the block's first write, and the
       skid buffer admits when at most 48 beats are left unread after that cycle's read.
     - ``unit-sfb``, ``unit-sfb_small``, ``make formal`` (skid), ``dp_skid``
   * - F-1
     - The beam weight tables were 192 RAMs of exactly 4,096 bits, the size up to which
       the RAM wrapper keeps an array as flops, so the large build carried 786 kbit of
       table flops and their read multiplexers.
     - high
     - One RAM per beam and lane, 32 words of ``32 N_ELEM`` bits, mapped to 1R1W
       register-file macros.
     - ``make synth`` (weight bank macros), ``make ram-check``, ``unit-wbank``
   * - F-2
     - After release a delayed beat shifted its lane for good and nothing reported it. The
       underrun and overrun counters after release could never count.
     - high
     - Lanes keep marking beats at ``LANE_MARK_PERIOD`` and the ingress checks each mark
       against its expected slot.
     - ``unit-ingress``, ``dp_slip``
   * - F-3
     - A mask commit left the solver with R built from the old array. At
       lambda = 1 - 2^-9 the beam stayed 16 to 22 dB below the optimum for a long time.
     - high
     - Mask and calibration commits restart the solver and keep the applied weights until
       the first post after the restart.
     - ``adp_mask``, ``adp_calrestart``
   * - F-4
     - Passes after pass 0 of a problem could be issued before its first pass 0 after
       reset, read a delay-RAM entry that was never written and write a row from it.
     - medium
     - A problem's later passes act only after its own pass 0 since reset.
     - ``unit-qrd`` (reset released at ten phases of the round), the solver checker in
       every top-level test
   * - F-5
     - During the alignment search an overrun on one lane flushed every lane in the same
       cycle. The path ran from one lane's FIFO through an OR of all lanes into every other
       lane, and missed setup by 537 ps when the ingress was placed around its lane
       blocks.
     - medium
     - The flush is registered, so the lanes empty in the cycle after the overrun. That
       cycle counts no overrun and cannot release, and the specification gives its
       outcome.
     - ``unit-ingress`` (restart flush with a pulse in either cycle and a lane disabled),
       ``dp_align``, ``dp_resync``, ``make pnr`` (ingress_reduced)
   * - F-6
     - The small build's canceller weight RAMs are exactly 4,096 bits, the size up to which
       the RAM wrapper kept an array as flops, so the canceller came to 99,916 cells and
       could not be laid out.
     - medium
     - Arrays of 4,096 bits or more go to macros.
     - ``make ram-check``, ``make synth`` (canceller), ``make gates``, ``make pnr`` (canc)
   * - F-7
     - A commit that switched a beam to the epoch number it already carried, or an
       auxiliary-set commit and a beam commit with one number switching within 240
       samples, left ``TRANS`` low on the blocks built from both weight sets, because only
       the number travelled with the frame.
     - medium
     - A switch flag travels with every frame from the beamformer through the canceller
       into the channel's history, and ``TRANS`` is taken from the flags.
     - ``unit-comb``, ``unit-canc``, ``unit-sfb``, ``unit-sfb_small``, ``ctl_trans_epoch``
   * - F-8
     - WRAP and FIXED bursts inside a present region were answered DECERR, and an
       unaligned INCR burst near a region end could be, because the loader took the last
       byte of every burst as ``AWADDR + (AWLEN + 1) x size - 1``.
     - low
     - The loader decodes the first and last byte by the burst type, and the
       specification states the bytes of each type.
     - ``unit-wbank``, ``make formal`` (loader), ``ctl_axi_burst``
   * - F-9
     - The first 15 blocks of every timeline were neither delivered nor counted in
       ``OUT_DROP``, so 240 samples per timeline were lost without a report.
     - high
     - A block is built from its own frame and the 15 after it, so the first blocks of a
       timeline are delivered, with ``DISC`` on the first.
     - ``unit-sfb``, ``unit-sfb_small``, ``dp_timeline_start``
   * - F-10
     - The layout port budgets did not compose. A receiving block took credit for a hold
       of 108.5 ps that no driving block promised, and each side of a path between units
       kept 0.8 of the period.
     - high
     - No minimum port delay on either side, and a maximum of 0.8 of the period outside
       an output and 0.25 outside an input, so that the two sides keep 0.95 of the
       period. The block above times straight input-to-output paths of a block it places.
     - ``make pnr``, ``make synth``
   * - F-11
     - ``make synth`` passed with a unit at negative slack.
     - medium
     - A negative slack fails the target.
     - ``make synth``

Release review
--------------

Before release 1.0 the RTL was read against the interface specification, independently of
its design. The cases RR-1 to RR-9 come from that reading and from the tests
written for it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - RR-1
     - After a re-sync or a reset, the first 15 valid frames of a timeline were analysed
       from history RAMs that still held the old timeline's samples, or nothing since
       reset. The stale data reached the saturation counts, the solver's snapshots and
       the power meter, although the modem outputs held those frames back.
     - high
     - The analysis bank flags each history RAM written on the current timeline and reads
       the others as zero, so samples before ``SYNC_TIME`` count as zero.
     - ``unit-afb`` (first 16 frames of four timelines, generation checker), ``dp_resync``,
       ``ctl_power``
   * - RR-2
     - A write of ``AUX_SEL`` without ``RESET`` changed the snapshot mask at once while
       the solver kept the selection of its last restart, so rows were rotated against an
       auxiliary beam that back-substitution then ignored, and wrong weights were posted
       with no flag.
     - high
     - The snapshot unit latches each beam's selection on the same restart pulse as the
       solver and masks with that copy.
     - ``unit-snap``, ``adp_auxsel_hold`` (fails on the old RTL)
   * - RR-3
     - A re-sync fill frame that carried the tag of a calibration or mask commit's restart
       frame restarted every adapting beam, against the specification.
     - low
     - The restart frame must be valid. A fill frame ends the run without a restart.
     - ``unit-snap`` (fill frames through and before the restart tag)
   * - RR-4
     - The merge of a second calibration or mask commit with the first one's restart was
       not stated in sample tags, and a second switch arriving in the cycle of the first
       restart frame both restarted the beams and extended the run.
     - medium
     - A second commit merges when ``T2 <= T1 + 288`` in both builds, and the tie cycle
       merges cleanly.
     - ``unit-snap`` (switches at and one cycle past the bound)
   * - RR-5
     - ``SOLVER_STATUS.FAULT`` cleared at an adapt reset or auxiliary switch request, not
       at the restart as specified.
     - low
     - The specification now states both clearing points. The RTL is unchanged.
     - ``adp_fault`` (cleared by an adapt reset), ``adp_fault_clear`` (the clearing
       cycle of each kind of clear)
   * - RR-6
     - A solution outside its formats, and a floor of zero with a zero diagonal, had no
       stated outcome.
     - medium
     - Saturation at each format is specified, and a zero diagonal is held whatever the
       floor.
     - ``unit-qrd_bsub`` (floor of zero drawn, diagonals at the floor, solutions past and
       next to the ends of every format)
   * - RR-7
     - ``COMMIT`` and ``CANCEL`` read back every bit written, against the rule that
       reserved bits read as zero, and a write waiting through the clearing sweep takes
       one cycle more than the reset table said.
     - low
     - The specification names both exceptions. The RTL is unchanged.
     - ``ctl_regs2`` (read-back), ``ctl_reset_commit`` (writes waiting through reset and
       the sweep)
   * - RR-8
     - ``INPUT_SHIFT`` applies to every solver pass after the write, so a write without
       ``RESET`` can split one update between two scalings.
     - low
     - At first none in the RTL. A later change takes ``INPUT_SHIFT`` with ``AUX_SEL``
       at each restart of the beam (LC-6).
     - ``unit-snap``, ``adp_sel_latch``
   * - RR-9
     - Magic widths, port names without a destination, and unused ports (the canceller's
       saturation input, the solver's skip event) went against the house rules.
     - low
     - Named widths in the packages, ports renamed by source and destination, unused
       logic removed. The release input of the weight bank, which nothing read, was later
       removed with its flop.
     - ``make lint``, the unit tests of the units touched
