// Top-level test environment

package dln_env_pkg;
  import dln_pkg::*;
  import dln_tb_pkg::*;
  import dln_ref_pkg::*;
  import dln_tap_pkg::*;

  // Outcome of an exact stage check
  typedef struct {
    int compared;
    int mismatches;
    int unmatched;
    int zeros;
    int clipped;
    int ties;
  } dln_exact_result_t;

  typedef logic [MAX_BEAM-1:0][N_LANE-1:0][31:0] dln_beam_words_t;

  // Outcome of the block check on one beam
  typedef struct {
    int delivered;
    int skid_drops;
    int end_drops;
    int data_blocks;
    int zero_blocks;
    real error_power;
    real signal_power;
    real worst_block_db;
    longint worst_block_tag;
  } dln_beam_result_t;

  class dln_env;
    int n_elem;
    int n_user;
    int n_aux;
    int seed;
    virtual dln_sys_if sys;
    dln_rng rng;
    dln_apb_master apb;
    dln_axi_master axi;
    dln_lane_model lanes;
    dln_beam_model beams;
    dln_ref_model model;
    longint reset_release_cycle;

    // Expected beamformer outputs of the tapped slots, for the canceller check
    dln_beam_words_t comb_expected[longint];
    longint unsigned clip_cycle[$];
    bit [MAX_BEAM-1:0] clip_beams[$];

    function new(int n_elem, int n_user, int n_aux, int seed, virtual dln_sys_if sys,
                 virtual dln_apb_if apb_vif, virtual dln_axi_if axi_vif,
                 virtual dln_lane_if lane_vif, virtual dln_beam_if beam_vif);
      this.n_elem = n_elem;
      this.n_user = n_user;
      this.n_aux = n_aux;
      this.seed = seed;
      this.sys = sys;
      rng = new(64'(seed));
      apb = new(apb_vif, sys);
      axi = new(axi_vif, sys, rng);
      lanes = new(lane_vif, sys, n_elem);
      beams = new(beam_vif, sys, n_user, rng);
      model = new(n_elem, n_user, n_aux, lanes);
    endfunction

    function longint unsigned cycle();
      return sys.cycle;
    endfunction

    // Start with reset high so that the first reset makes a falling edge
    task idle();
      sys.rst_n <= 1'b1;
      sys.sync  <= 1'b0;
      apb.idle();
      axi.idle();
      lanes.idle();
      beams.idle();
    endtask

    task start();
      fork
        lanes.run();
        beams.run();
        watch_release();
        track_cycle();
      join_none
    endtask

    local task track_cycle();
      forever begin
        @(posedge sys.clk);
        dln_report::cycle_now = sys.cycle;
      end
    endtask

    task wait_cycles(int count);
      repeat (count) @(posedge sys.clk);
    endtask

    // Reset and the clearing sweep ---------------------------------------------------------

    task reset(int cycles = 4);
      @(posedge sys.clk);
      sys.rst_n <= 1'b0;
      sys.checks_on <= 1'b1;
      repeat (cycles) @(posedge sys.clk);
      sys.rst_n <= 1'b1;
      reset_release_cycle = sys.cycle + 1;
      model.reset();
      beams.clear();
    endtask

    // Poll STATUS until INIT_DONE; the read itself waits out the sweep
    task wait_init(int limit = 200);
      bit [31:0] status = 0;
      for (int i = 0; i < limit && !status[STATUS_INIT_DONE]; i++) apb.rd(REG_STATUS, status);
      void'(dln_report::check(status[STATUS_INIT_DONE], "STATUS.INIT_DONE never set"));
    endtask

    // Registers ----------------------------------------------------------------------------

    task write_reg(bit [11:0] addr, bit [31:0] data);
      apb.wr(addr, data);
      case (addr)
        REG_LANE_EN: model.lane_en_reg = data;
        REG_SYNC_TIME_LO: model.sync_time_reg[31:0] = {data[31:4], 4'h0};
        REG_SYNC_TIME_HI: model.sync_time_reg[63:32] = data;
        REG_MASK_SHADOW: model.mask_shadow = data;
        default: ;
      endcase
    endtask

    task read_reg(bit [11:0] addr, output bit [31:0] data);
      apb.rd(addr, data);
    endtask

    function bit [11:0] lane_reg(bit [11:0] base, int lane);
      return base + 12'(LANE_STRIDE * lane);
    endfunction

    // Alignment ----------------------------------------------------------------------------

    task set_sync_time(longint sync_time);
      write_reg(REG_SYNC_TIME_LO, sync_time[31:0]);
      write_reg(REG_SYNC_TIME_HI, sync_time[63:32]);
    endtask

    // Pulse sync_i for one cycle, which starts the model's alignment search; with a phase,
    // pulse on the cycle whose sample time has that remainder modulo 16
    task pulse_sync(int phase = -1);
      longint pulse;
      @(posedge sys.clk);
      while (phase >= 0 && model.running_at(
          sys.cycle + 1
      ) && (model.time_at(
          sys.cycle + 1
      ) & 15) != phase)
        @(posedge sys.clk);
      sys.sync <= 1'b1;
      pulse = sys.cycle + 1;
      @(posedge sys.clk);
      sys.sync <= 1'b0;
      model.sync_pulse(pulse);
      dln_report::note($sformatf("sync pulse in cycle %0d", pulse));
    endtask

    // Pulse sync_i in a given cycle, which must be at least two cycles ahead
    task pulse_sync_at(longint pulse_cycle);
      void'(dln_report::check(longint'(sys.cycle) + 2 <= pulse_cycle, $sformatf(
                              "sync pulse for cycle %0d set up too late", pulse_cycle)));
      while (longint'(sys.cycle) < pulse_cycle - 2) @(posedge sys.clk);
      pulse_sync();
      dln_report::check_eq(model.pulse_cycle, pulse_cycle, "cycle of the sync pulse");
    endtask

    // Step the model's alignment search through the cycles whose beats have been presented
    local task watch_release();
      forever begin
        @(posedge sys.clk);
        model.search_until(longint'(sys.cycle) - 1);
      end
    endtask

    task wait_running(int limit = 4000);
      for (int i = 0; i < limit && !model.running_at(sys.cycle); i++) @(posedge sys.clk);
      void'(dln_report::check(model.running_at(sys.cycle), "lanes never released"));
    endtask

    function longint time_now();
      return model.time_at(sys.cycle);
    endfunction

    task wait_time(longint sample_time);
      while (model.time_at(sys.cycle) < sample_time) @(posedge sys.clk);
    endtask

    // Weight loader ------------------------------------------------------------------------

    // Write one burst as firmware would and keep the model's shadow in step
    task load_burst(bit [16:0] addr, bit [127:0] data[$], output bit [1:0] resp,
                    input bit [15:0] strb[$] = {});
      bit [1:0] expected;
      bit full = 1;
      if (strb.size() == 0) foreach (data[i]) strb.push_back(16'hFFFF);
      foreach (strb[i]) if (strb[i] != 16'hFFFF) full = 0;
      axi.write_burst(addr, data, strb, resp);
      expected = model.axi_response(axi.aw_cycle, addr, data.size(), 3'd4, AXI_BURST_INCR, full);
      dln_report::check_eq(resp, expected, $sformatf("BRESP of the burst to 0x%05h", addr));
      model.axi_open(axi.aw_cycle, axi.b_cycle, model.axi_target(addr));
      if (resp == AXI_RESP_OKAY) model.axi_store(addr, data);
    endtask

    // A full table of one beam region, word (32 k + e)
    task load_region(bit [16:0] base, bit [31:0] words[N_SUB][MAX_ELEM]);
      bit [127:0] data [$];
      bit [  1:0] resp;
      for (int k = 0; k < N_SUB; k++) begin
        for (int e = 0; e < MAX_ELEM; e += 4) begin
          data.push_back({words[k][e+3], words[k][e+2], words[k][e+1], words[k][e]});
        end
      end
      load_burst(base, data, resp);
    endtask

    task load_user(int beam, bit [31:0] words[N_SUB][MAX_ELEM]);
      load_region(AXI_USER_BASE + 17'(AXI_REGION_BYTES * beam), words);
    endtask

    task load_aux(int aux, bit [31:0] words[N_SUB][MAX_ELEM]);
      load_region(AXI_AUX_BASE + 17'(AXI_REGION_BYTES * aux), words);
    endtask

    task load_cal(bit [31:0] words[MAX_ELEM]);
      bit [127:0] data [$];
      bit [  1:0] resp;
      for (int e = 0; e < MAX_ELEM; e += 4)
        data.push_back({words[e+3], words[e+2], words[e+1], words[e]});
      load_burst(AXI_CAL_BASE, data, resp);
    endtask

    // The same weight vector in every subband
    static function void flat_table(bit [31:0] vector[MAX_ELEM],
                                    output bit [31:0] words[N_SUB][MAX_ELEM]);
      for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) words[k][e] = vector[e];
    endfunction

    // Unity on one element, zero elsewhere
    task load_pass_through(int beam, int elem);
      bit [31:0] vector[MAX_ELEM];
      bit [31:0] words[N_SUB][MAX_ELEM];
      foreach (vector[e]) vector[e] = (e == elem) ? UNITY_Q14 : 0;
      flat_table(vector, words);
      load_user(beam, words);
    endtask

    // Commits ------------------------------------------------------------------------------

    // First frame boundary at least lead samples ahead
    function longint commit_time(int lead = 256);
      return (time_now() + lead + 15) & ~64'hF;
    endfunction

    task commit(bit [31:0] targets, longint commit_time, byte unsigned epoch,
                output bit [3:0] code);
      bit [31:0] word = targets | (32'(epoch) << EPOCH_LSB);
      bit [31:0] status;
      bit slverr;
      bit [3:0] expected;
      write_reg(REG_COMMIT_TIME_LO, commit_time[31:0]);
      write_reg(REG_COMMIT_TIME_HI, commit_time[63:32]);
      apb.write(REG_COMMIT, word, slverr);
      expected = model.commit(apb.done_cycle, word, commit_time);
      apb.rd(REG_COMMIT_STATUS, status);
      code = status[3:0];
      dln_report::check_eq(status[3:0], expected, $sformatf(
                           "COMMIT_CODE of commit 0x%08h at %0d", word, commit_time));
      dln_report::check_eq(slverr, expected != CODE_OK, "PSLVERR of the COMMIT write");
      dln_report::note(
          $sformatf(
          "commit targets 0x%03h epoch %0d at time %0d: code %0d", targets, epoch, commit_time, code
          ));
    endtask

    // Commit that the test needs accepted
    task commit_ok(bit [31:0] targets, longint commit_time, byte unsigned epoch);
      bit [3:0] code;
      commit(targets, commit_time, epoch, code);
      void'(dln_report::check(
          code == CODE_OK, $sformatf("commit of 0x%03h refused with code %0d", targets, code)
      ));
    endtask

    function bit [31:0] all_user_targets();
      return (32'd1 << n_user) - 1;
    endfunction

    task cancel(bit [31:0] targets, output bit [3:0] code);
      bit [31:0] status;
      bit slverr;
      bit [3:0] expected;
      apb.write(REG_CANCEL, targets, slverr);
      expected = model.cancel(apb.done_cycle, targets);
      apb.rd(REG_COMMIT_STATUS, status);
      code = status[7:4];
      dln_report::check_eq(status[7:4], expected, $sformatf("CANCEL_CODE of cancel 0x%03h", targets
                           ));
      dln_report::check_eq(slverr, expected != CODE_CANCEL_OK, "PSLVERR of the CANCEL write");
    endtask

    // Output checks ------------------------------------------------------------------------

    // Match one beam's blocks against the delivery rules, epochs and, where the weights are
    // flat, the time-domain expected samples. Blocks beyond the horizon are left alone.
    function void check_beam(int beam, longint horizon, output dln_beam_result_t result);
      dln_expected_block_t expected[$];
      int pointer = 0;
      int previous_gen = -1;
      real worst_error = 0.0;
      longint stall_cycles = 0;
      int latest_gen = model.has_timeline() ? model.timelines[$].gen : -1;
      result = '{default: 0};
      result.worst_block_db = -300.0;
      model.advance(sys.cycle);
      model.expected_blocks(horizon, expected);

      // Add up the cycles in which a beat waited for the modem. A skid buffer drop needs more
      // than 48 of them, so below that every block passed over is a loss the rules do not allow.
      foreach (beams.blocks[beam][i])
      for (int s = 0; s < BLOCK_LEN; s++)
      stall_cycles += longint'(beams.blocks[beam][i].accept_cycle[s]) -
          longint'(beams.blocks[beam][i].present_cycle[s]);

      foreach (beams.blocks[beam][i]) begin
        dln_block_t block = beams.blocks[beam][i];
        int found = -1;
        int skipped = 0;
        byte unsigned epoch;
        bit trans;
        bit disc;
        real block_error = 0.0;
        real block_signal = 0.0;
        bit all_zero = 1;
        bit zero_expected = 0;
        bit any_usable = 0;
        for (int j = pointer; j < expected.size(); j++) begin
          if (expected[j].kind == BLOCK_DELIVER && expected[j].tag == block.tag) begin
            found = j;
            break;
          end
        end
        // Stop at the horizon of the latest timeline, which older timelines' tags may pass
        if (found < 0) begin
          if (block.tag > horizon &&
              (pointer >= expected.size() || expected[pointer].gen == latest_gen))
            break;
          dln_report::error(
              $sformatf(
              "beam %0d delivered block %0d, which the rules do not deliver", beam, block.tag));
          continue;
        end

        // Count what was passed over
        for (int j = pointer; j < found; j++) begin
          skipped++;
          if (expected[j].kind == BLOCK_DELIVER) begin
            result.skid_drops++;
            if (stall_cycles <= 48)
              dln_report::error($sformatf(
                                "beam %0d never delivered block %0d (generation %0d), with the modem stalling %0d cycles",
                                beam,
                                expected[j].tag,
                                expected[j].gen,
                                stall_cycles
                                ));
          end else begin
            result.end_drops++;
          end
        end
        disc = (expected[found].gen != previous_gen) || (skipped > 0);
        if (block.disc != disc)
          dln_report::error(
              $sformatf(
              "beam %0d block %0d has DISC=%0b, expected %0b", beam, block.tag, block.disc, disc));
        model.block_epoch(beam, expected[found].gen, block.tag, epoch, trans);
        if (block.epoch != epoch || block.trans != trans)
          dln_report::error($sformatf(
                            "beam %0d block %0d has EPOCH %0d TRANS %0b, expected %0d %0b",
                            beam,
                            block.tag,
                            block.epoch,
                            block.trans,
                            epoch,
                            trans
                            ));
        dln_report::checks++;
        result.delivered++;

        // Compare the samples
        for (int s = 0; s < BLOCK_LEN; s++) begin
          bit usable;
          bit exact_zero;
          longint sample_time = block.tag + s;
          dln_cplx_t y = model.beam_sample(
              beam, expected[found].gen, sample_time, usable, exact_zero
          );
          int index = model.timeline_index(expected[found].gen);
          longint end_time = model.timelines[index].end_time;
          if (exact_zero) begin
            zero_expected = 1;
            if (block.data[s] != 0) all_zero = 0;
            continue;
          end
          if (!usable) continue;
          if (end_time != TIME_NONE && sample_time >= end_time - 1 && sample_time <= end_time + 1)
            continue;
          any_usable = 1;
          block_error += (cpx_re(block.data[s]) - y.re) ** 2 + (cpx_im(block.data[s]) - y.im) ** 2;
          block_signal += y.re ** 2 + y.im ** 2;
        end
        if (zero_expected) begin
          result.zero_blocks++;
          if (!all_zero)
            dln_report::error(
                $sformatf("beam %0d block %0d is not zero under all-zero weights", beam, block.tag
                ));
        end
        if (any_usable) begin
          result.data_blocks++;
          result.error_power += block_error;
          result.signal_power += block_signal;
          if (block_error > worst_error) begin
            worst_error = block_error;
            result.worst_block_tag = block.tag;
          end
        end
        pointer = found + 1;
        previous_gen = expected[found].gen;
      end

      // Worst block against the beam's mean block power
      if (result.data_blocks > 0 && result.signal_power > 0.0)
        result.worst_block_db = 10.0 * $log10(
            (worst_error + 1.0e-9) * result.data_blocks / result.signal_power
        );

      // Everything up to the horizon must have come out
      begin
        int missing = 0;
        int first_missing = -1;
        for (int j = pointer; j < expected.size(); j++) begin
          if (expected[j].kind != BLOCK_DELIVER) continue;
          if (first_missing < 0) first_missing = j;
          missing++;
        end
        if (missing > 0)
          dln_report::error($sformatf(
                            "beam %0d never delivered %0d blocks, the first %0d (generation %0d)",
                            beam,
                            missing,
                            expected[first_missing].tag,
                            expected[first_missing].gen
                            ));
      end
    endfunction

    // Print one block's samples beside the model's
    function void dump_block(int beam, int generation, longint tag);
      foreach (beams.blocks[beam][i]) begin
        if (beams.blocks[beam][i].tag != tag) continue;
        for (int s = 0; s < BLOCK_LEN; s++) begin
          bit usable;
          bit exact_zero;
          dln_cplx_t y = model.beam_sample(beam, generation, tag + s, usable, exact_zero);
          bit [31:0] seen = beams.blocks[beam][i].data[s];
          dln_report::note($sformatf(
                           "  beam %0d time %0d: seen (%0d, %0d), model (%0.1f, %0.1f)%s",
                           beam,
                           tag + s,
                           cpx_re(
                               seen
                           ),
                           cpx_im(
                               seen
                           ),
                           y.re,
                           y.im,
                           usable ? "" : ", not modelled"
                           ));
        end
      end
    endfunction

    function real error_db(dln_beam_result_t result);
      if (result.signal_power <= 0.0) return 0.0;
      return 10.0 * $log10((result.error_power + 1.0e-9) / result.signal_power);
    endfunction

    // Element-to-beam latency of every delivered beat of a timeline, min and max
    function void beam_latency(int beam, int generation, output longint lowest,
                               output longint highest);
      int index = model.timeline_index(generation);
      dln_timeline_t timeline = model.timelines[index];
      int lane = timeline.last_lane;
      lowest  = 64'sh7FFF_FFFF_FFFF_FFFF;
      highest = -1;
      foreach (beams.blocks[beam][i]) begin
        dln_block_t block = beams.blocks[beam][i];
        if (block.tag < timeline.sync_time || block.tag >= timeline.end_time) continue;
        for (int s = 0; s < BLOCK_LEN; s++) begin
          longint link = timeline.mark_index[lane] + (block.tag + s - timeline.sync_time);
          longint latency = longint'(block.present_cycle[s]) - longint'(lanes.present_cycle(
              lane, link
          ));
          if (latency < lowest) lowest = latency;
          if (latency > highest) highest = latency;
        end
      end
    endfunction

    // Exact stage checks -------------------------------------------------------------------

    function void tap_clear();
      dln_tap_pkg::clear();
      comb_expected.delete();
      clip_cycle.delete();
      clip_beams.delete();
    endfunction

    // One key per sample time of a generation
    static function longint slot_key(dln_tap_slot_t at);
      return {at.gen, 60'(at.tag + 64'(at.slot))};
    endfunction

    // Report the first few mismatches of a stage as cases
    static function void exact_mismatch(int count, string what);
      if (count <= 8) dln_report::error(what);
    endfunction

    // Every tapped ingress sample against the calibration formula and the lane stimulus
    function void check_ingress_exact(output dln_exact_result_t result);
      result = '{default: 0};
      model.advance(sys.cycle);
      foreach (element_log[i]) begin
        int generation = model.generation_of(element_log[i].at.gen);
        longint sample_time = longint'(element_log[i].at.tag) + longint'(element_log[i].at.slot);
        for (int e = 0; e < n_elem; e++) begin
          bit [31:0] x;
          bit [31:0] c;
          bit [31:0] expected = 0;
          bit [31:0] seen = element_log[i].data[e];
          bit clip = 0;
          bit tie = 0;
          if (model.element_input(e, generation, sample_time, x, c))
            expected = dln_ref_model::calibrate(x, c, clip, tie);
          else result.zeros++;
          result.compared++;
          result.clipped += clip;
          result.ties += tie;
          if (seen != expected) begin
            result.mismatches++;
            exact_mismatch(result.mismatches, $sformatf(
                           "ingress element %0d time %0d: sample %08h, coefficient %08h, expected %08h, seen %08h",
                           e,
                           sample_time,
                           x,
                           c,
                           expected,
                           seen
                           ));
          end
        end
      end
      dln_report::checks++;
    endfunction

    // Every tapped beamformer output slot against the beam sums of its tapped input slot
    function void check_comb_exact(output dln_exact_result_t result);
      int input_of[longint];
      result = '{default: 0};
      model.advance(sys.cycle);
      comb_expected.delete();
      clip_cycle.delete();
      clip_beams.delete();
      foreach (subband_log[i]) input_of[slot_key(subband_log[i].at)] = i;
      foreach (comb_log[i]) begin
        dln_tap_slot_t at = comb_log[i].at;
        longint key = slot_key(at);
        int generation = model.generation_of(at.gen);
        dln_beam_words_t expected = '0;
        bit [MAX_BEAM-1:0] clipped = '0;
        if (!input_of.exists(key)) begin
          result.unmatched++;
          continue;
        end
        for (int l = 0; l < N_LANE; l++) begin
          bit [31:0] subband[MAX_ELEM];
          foreach (subband[e])
          subband[e] = (e < n_elem) ? subband_log[input_of[key]].data[e][l] : 0;
          for (int b = 0; b < n_user + n_aux; b++) begin
            bit clip;
            bit tie;
            bit [31:0] seen = comb_log[i].data[b][l];
            expected[b][l] =
                model.comb_sample(b, generation, at.tag, int'(at.slot), l, subband, clip, tie);
            result.compared++;
            result.clipped += clip;
            result.ties += tie;
            if (expected[b][l] == 0) result.zeros++;
            clipped[b] |= clip;
            if (seen != expected[b][l]) begin
              result.mismatches++;
              exact_mismatch(result.mismatches, $sformatf(
                             "beamformer beam %0d frame %0d slot %0d lane %0d (subband %0d): expected %08h, seen %08h",
                             b,
                             at.tag,
                             at.slot,
                             l,
                             dln_ref_model::subband_of(
                                 int'(at.slot), l
                             ),
                             expected[b][l],
                             seen
                             ));
            end
          end
        end
        comb_expected[key] = expected;
        clip_cycle.push_back(at.cycle);
        clip_beams.push_back(clipped);
      end
      dln_report::checks++;
    endfunction

    // Tapped canceller outputs of the beams in bypass against the canceller formula with zero
    // weights, on the expected beamformer outputs
    function void check_canc_exact(bit [MAX_USER-1:0] bypass, output dln_exact_result_t result);
      bit [31:0] zero_weight[MAX_AUX];
      result = '{default: 0};
      foreach (zero_weight[a]) zero_weight[a] = 0;
      foreach (canc_log[i]) begin
        longint key = slot_key(canc_log[i].at);
        dln_beam_words_t beams;
        if (!comb_expected.exists(key)) begin
          result.unmatched++;
          continue;
        end
        beams = comb_expected[key];
        for (int u = 0; u < n_user; u++) begin
          if (!bypass[u]) continue;
          for (int l = 0; l < N_LANE; l++) begin
            bit [31:0] aux[MAX_AUX];
            bit [31:0] expected;
            bit [31:0] seen = canc_log[i].data[u][l];
            bit clip;
            foreach (aux[a]) aux[a] = (a < n_aux) ? beams[n_user+a][l] : 0;
            expected = dln_ref_model::cancel_sample(beams[u][l], aux, zero_weight, clip);
            result.compared++;
            result.clipped += clip;
            if (seen != expected) begin
              result.mismatches++;
              exact_mismatch(result.mismatches, $sformatf(
                             "canceller beam %0d frame %0d slot %0d lane %0d: expected %08h, seen %08h",
                             u,
                             canc_log[i].at.tag,
                             canc_log[i].at.slot,
                             l,
                             expected,
                             seen
                             ));
            end
          end
        end
      end
      dln_report::checks++;
    endfunction

    // Expected beamformer saturations of a beam in tapped slots from one cycle to another
    function int comb_clips(int beam, longint unsigned from_cycle, longint unsigned to_cycle);
      int count = 0;
      foreach (clip_cycle[i])
      if (clip_beams[i][beam] && clip_cycle[i] >= from_cycle && clip_cycle[i] < to_cycle) count++;
      return count;
    endfunction

    // Horizon for the block check: blocks whose samples were popped long enough ago
    function longint horizon(int margin = 720);
      return time_now() - margin;
    endfunction
  endclass

  // Test base and registry
  virtual class dln_test;
    dln_env env;
    pure virtual task run();
  endclass

  virtual class dln_test_creator;
    pure virtual function dln_test create();
  endclass

  class dln_test_registry;
    static dln_test_creator creators[string];

    static function bit add(string name, dln_test_creator creator);
      creators[name] = creator;
      return 1;
    endfunction
  endclass

endpackage
