Verification
============

The block is verified at two levels. Each unit has a self-checking testbench in
``dv/unit/<unit>`` that compares the unit, cycle by cycle or sample by sample, with a
behavioural model or a NumPy model written from the specification, and binds a checker
module with the unit's concurrent assertions. The top-level testbench in ``dv/top`` drives
the ports through bus, lane and modem models and compares the outputs with a
transaction-level reference model in SystemVerilog (``dv/top/dln_ref_model.sv``) and, for
subband-varying weights, with the float filter bank in ``dv/py/dln_fbank.py``. The top-level
tests were written from the interface specification without reading the RTL.

Every test runs with assertions on, from random initial state, on a fixed seed listed in
``dv/top/tests.list``. The top-level testbench also binds the unit checkers of the
ingress, analysis bank, beamformer, snapshot unit, solver, canceller, power meter, synthesis bank
and weight bank, so their assertions (one weight epoch per frame at the beamformer and
canceller outputs among them) hold in every top-level test. ``make test`` runs them all
and ends with a pass and fail count.
Tests that fail and are kept as known issues are listed in ``dv/known_issues.list`` and
in the README. The RAM wrappers are checked on their own, as flops and as tiles of the
macro simulation models, with random reads, writes and write masks (``make ram-check``,
which ``make synth`` also runs).

Testbench models
----------------

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - Behaviour
   * - Lane transport
     - ``dv/common/dln_tb_pkg.sv``
     - JESD204C transport-layer samples per lane with skew, marked beats, gaps and link drops
   * - Modem sink
     - ``dv/common/dln_tb_pkg.sv``
     - Random ``tready`` stalls from a seed, checks held beats and block framing
   * - APB and AXI masters
     - ``dv/common/dln_tb_pkg.sv``
     - Firmware accesses, bursts with strobes, responses
   * - Scene
     - ``dv/common/dln_scene_pkg.sv``
     - 8x4 planar array, QAM users, CW and wideband interferers, element noise and gain,
       phase and delay errors
   * - Host
     - ``dv/common/dln_scene_pkg.sv``
     - True-time-delay beam weights per subband and auxiliary beams with nulls
   * - Reference model
     - ``dv/top/dln_ref_model.sv``
     - Alignment, time tags, commits and refusals, epochs, block delivery, expected samples
       for subband-flat weights
   * - Float chain
     - ``dv/py/dln_fbank.py``
     - Analysis and synthesis banks, beamformer and canceller in floating point

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``dp_smoke``
     - both
     - Alignment, one commit, output samples and latency
   * - ``dp_passthru``
     - both
     - Pass-through and combined weights on wideband noise, reconstruction error, latency
       unchanged across commits
   * - ``dp_stall``
     - both
     - Random modem stalls, every valid sample delivered or its block counted
   * - ``dp_gaps``
     - both
     - Gaps and link drops after release, zero fill, counters, no slip
   * - ``dp_skew``
     - both
     - A lane at 24 samples of skew, a gap between a marked beat and the release
   * - ``dp_reset``
     - both
     - Reset at power-on and in mid-traffic, an access on every port right after
       ``INIT_DONE``
   * - ``dp_resync``
     - both
     - Re-sync while running, old blocks delivered or counted, ``DISC`` on the new timeline
   * - ``dp_calmask``
     - both
     - Calibration and mask commits on the exact sample
   * - ``dp_soak``
     - large
     - Shadow loads and commits every 50 us with every beam running (the auxiliary set in
       every second commit), every block checked, one latency over all epochs
   * - ``ctl_regs``
     - both
     - Reset values, access rules, W1C and read-to-clear counters
   * - ``ctl_axi_read``
     - both
     - Reads answered with SLVERR beats
   * - ``ctl_axi_refuse``
     - large
     - Every loader refusal, and a partial strobe on beat 200 of 256 leaving the shadow
       table unchanged
   * - ``ctl_axi_open``
     - large
     - Commits against an open burst
   * - ``ctl_commit_refuse``
     - large
     - Every refusal code from a state the refused request would have changed
   * - ``ctl_commit_lead``
     - large
     - Commits at the minimum lead and one sample inside it
   * - ``ctl_repoint``
     - large
     - Re-point of beam 2 and the auxiliary set while the other beams run, epochs and
       ``TRANS`` on the output blocks
   * - ``ctl_mask``
     - large
     - Element mask commits, including a shadow rewritten after acceptance
   * - ``ctl_cancel``
     - large
     - Cancels of part of a multi-target commit, before and after ``T``
   * - ``ctl_resync``
     - large
     - Commits across a re-sync, an entry already at ``T`` applied whole
   * - ``ctl_resync_fast``
     - large
     - The same with a release that overtakes the entry's frame
   * - ``ctl_steer``
     - both
     - Steered beams from the scene and host models against the float chain

   * - ``adp_converge``
     - both
     - Two interferers 30 dB above the noise, output SINR against the optimum for the same
       auxiliary subspace after 256 updates
   * - ``adp_auxswitch``
     - large
     - Auxiliary-set switch while converged, zeroing from the switch frame, re-convergence
   * - ``adp_zeroaux``
     - large
     - All-zero auxiliary input, weights held, no fault
   * - ``adp_burst``
     - large
     - Saturating burst, skipped snapshots, frozen weights, recovery after a reset
   * - ``adp_reset_window``
     - large
     - Adapt reset inside the beam's post window
   * - ``adp_mask``
     - large
     - Element masked while converged, dip and recovery
   * - ``adp_edge``
     - large
     - Interferer on a subband edge

The adaptive checks in ``dv/py`` fit the weights the block applies from its output and
compare the output SINR with the Wiener optimum per subband (computed without the desired
user) and with a float exponentially weighted RLS run on the same snapshots.

Planned cases
-------------

* Two CW interferers 1.8 MHz apart in one subband at the top level (the snapshot unit's
  own test covers the snapshot choice).
* A directed CORDIC overflow at the top level, to drive ``SOLVER_STATUS.FAULT`` and its
  interrupt.
* The adaptive tests on the small build, other than ``adp_converge``, and more seeds.

Coverage
--------

``make coverage`` runs the same suite as ``make test`` (every unit test and every line of
``dv/top/tests.list``, with the same pass and fail rules and the same known issues) on
builds instrumented with Verilator's ``--coverage-line`` and ``--coverage-user``, in the
``coverage`` folder of the build directory. Because it is a superset of ``make test``, CI
can run it in place of ``make test``. Only the RTL is instrumented for lines and branches
(``dv/coverage/dln_cov.vlt``), while the cover properties of the checkers are kept. A test
that fails and is not a known issue fails the target, and only passing tests contribute
coverage data. The data of every test are merged with ``verilator_coverage``, and
``scripts/coverage_report.py`` prints the figures of each ``rtl/*.sv`` file and of the
whole RTL. The target fails below 90% of lines or 90% of branches.

The figures are Verilator's own. A line point is a statement block, each arm of an
``if``/``else`` and each ``case`` item. A branch point is one arm of a conditional
operator, or the implicit ``else`` of an ``if`` that has none (the arm that is taken when
the condition is false). A point counts once, whichever instances, builds and tests
reached it. In the annotated sources in ``coverage/annotate`` of the build directory, a
line that carries a point no test reached starts with ``%`` or ``~``.

You can exclude a point only through ``dv/coverage/exclusions.txt``, one rule a line with
the file, the kind of point, a text on the point's source line (or the first line of a
function) and the reason. A rule that no longer matches any point fails the report, so a
stale rule cannot hide new code. The list holds functions that are evaluated only at
elaboration, defaults of state machines whose encodings are all named or never loaded,
code that neither build instantiates, and ``if`` arms that end in ``return``. Verilator
5.052 never counts such an arm although the function runs. Note that it also gives no
points to functions in packages (``dln_saturate`` and ``qrd_narrow`` among them), so their
saturation arms are not measured.

Every cover property and covergroup in the bound checkers and in ``dv/top`` is reported.
A cover point that no passing test reaches fails the target unless it is listed, with its
reason, in ``dv/coverage/cover_known.txt``. The cover points stand for these cases of the
test plan.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover points
     - Cases
   * - Port checker (``dv/top``)
     - ``c_beam_stall``, ``c_beam_disc``, ``c_beam_trans``, ``c_axi_slverr``,
       ``c_axi_decerr``, ``c_axi_read_refused``, ``c_apb_refused``, ``c_reset_in_traffic``
     - Modem stalls, ``DISC`` and ``TRANS`` on delivered beats, loader refusals and reads,
       a refused commit write, reset with beams running
   * - Weight bank
     - ``c_refuse_no_time``, ``c_refuse_no_target``, ``c_refuse_unaligned``,
       ``c_refuse_late``, ``c_refuse_pending``, ``c_refuse_axi_open``
     - Each commit refusal code
   * - Weight bank
     - ``c_commit_beam_and_aux``, ``c_commit_cal``, ``c_commit_mask``,
       ``c_cal_table_write``
     - Re-point of a beam with the auxiliary set, calibration and mask commits, a
       calibration load
   * - Weight bank
     - ``c_cancel_ok``, ``c_cancel_late``, ``c_cancel_none``, ``c_sync_cancel``
     - Each cancel outcome, pending commits cancelled by a re-sync
   * - Weight bank
     - ``c_lane_gap``, ``c_lane_link_drop``, ``c_lane_underrun``, ``c_lane_overrun``,
       ``c_lane_missed_mark``
     - Each lane error counter
   * - Weight bank
     - ``c_comb_saturation``, ``c_canc_saturation``, ``c_snapshot_skip``,
       ``c_solver_post``, ``c_solver_held``, ``c_solver_fault``
     - Saturating burst, skipped snapshots, posts, held subbands, a solver fault
   * - Ingress
     - ``c_release``, ``c_resync_running``, ``c_cal_applied``, ``c_mask_applied``
     - Alignment, re-sync while running, calibration and mask applied on their sample
   * - Beamformer
     - ``c_beam_switch``, ``c_aux_switch``, ``c_beam_and_aux_switch``
     - Weight switches of a beam, of the auxiliary set and of both on one frame
   * - Canceller
     - ``c_flip``, ``c_zero_set``, ``c_zero_cleared``
     - Posted weights applied, zeroing after a reset and its release by a later post
   * - Synthesis bank
     - ``c_room_drop``, ``c_ended_drop``, ``c_full``
     - Blocks dropped for room and at a re-sync, a full skid buffer
   * - Solver
     - ``c_post``, ``c_post_held``, ``c_fault``, ``c_reset_in_window``
     - Posts, a post with held subbands, a CORDIC fault, a reset inside the capture window
   * - Snapshot unit
     - ``c_skip``, ``c_restart``
     - Skipped snapshots, a beam restart
