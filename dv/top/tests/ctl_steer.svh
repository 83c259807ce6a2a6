// Steered user beams from the scene and host models

class ctl_steer extends ctl_base;
  // Look directions (direction cosines) of the users, the CW and the wideband interferer
  real user_u[4] = '{0.35, -0.40, 0.05, -0.15};
  real user_v[4] = '{0.10, 0.20, -0.45, -0.05};
  real user_offset[4] = '{-100.0e6, 60.0e6, 0.0, 150.0e6};
  real cw_u = 0.60;
  real cw_v = 0.30;
  real cw_freq = 3.5 * 14.4e6;
  real cw_amplitude = 4500.0;
  int samples = 7000;

  // Fill the lanes from the scene, element e on lane e
  function void fill_lanes(dln_scene_pkg::dln_scene scene);
    logic [31:0] words[];
    env.lanes.resize(samples);
    for (int n = 0; n < samples; n++) begin
      scene.step(words);
      for (int e = 0; e < env.n_elem; e++) env.lanes.samples[e][n] = words[e];
    end
  endfunction

  // Weights of one beam towards (u, v), loaded into its shadow bank
  task load_steered(dln_scene_pkg::dln_host host, int beam, real u, real v, int fd);
    logic [31:0] region[dln_scene_pkg::REGION_WORDS];
    bit [31:0] words[N_SUB][MAX_ELEM];
    host.quiescent(u, v, region);

    // Words of elements the build lacks carry junk, which the loader must discard
    for (int k = 0; k < N_SUB; k++) begin
      for (int e = 0; e < MAX_ELEM; e++) begin
        words[k][e] = (e < env.n_elem) ? region[32*k+e] : 32'h2000_6000;
        $fwrite(fd, "%h\n", words[k][e]);
      end
    end
    env.load_user(beam, words);
  endtask

  virtual task run();
    dln_scene_pkg::dln_scene scene;
    dln_scene_pkg::dln_host host;
    int cw_beam = env.n_user - 1;
    int fd;
    longint switch_time;
    longint last_time;
    dln_beam_result_t result;

    // Place users for every beam but the last, which looks at the CW interferer
    dln_report::note("ctl_steer: building the scene");
    scene = new(env.n_elem, 64'(env.seed) * 977 + 5);
    scene.noise_rms = 400.0;
    scene.draw_errors(0.5, 5.0, 0.2);
    for (int b = 0; b < env.n_user - 1; b++)
      void'(scene.add_qam(user_u[b], user_v[b], 3000.0, user_offset[b], 4, 0.25));
    void'(scene.add_cw(cw_u, cw_v, cw_amplitude, cw_freq));
    void'(scene.add_noise(-0.60, -0.35, 3000.0, -50.0e6, 200.0e6));
    scene.build();
    fill_lanes(scene);
    dln_report::note($sformatf(
                     "ctl_steer: %0d samples per element, %0d clipped", samples, scene.clip_count));
    void'(dln_report::check(scene.clip_count == 0, "the scene clipped element samples"));

    // Reset, load quiescent weights from the host model, align and commit
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    env.set_sync_time(sync_time);
    host = new(env.n_elem);
    fd   = $fopen("steer_weights.txt", "w");
    for (int b = 0; b < cw_beam; b++) load_steered(host, b, user_u[b], user_v[b], fd);
    load_steered(host, cw_beam, cw_u, cw_v, fd);
    $fclose(fd);
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_time(switch_time + 240 + 16 * 160);
    env.wait_cycles(800);

    // Check delivery, epochs and DISC here, the data in check_ctl_steer.py
    for (int b = 0; b < env.n_user; b++) begin
      env.check_beam(b, env.horizon(), result);
      void'(dln_report::check(result.delivered > 0, $sformatf("beam %0d delivered nothing", b)));
    end

    // Dump the element samples, the blocks and the scene figures
    dln_report::note("ctl_steer: writing element samples and beam blocks");
    last_time = env.horizon() + 16 + 256;
    fd = $fopen("steer_elements.txt", "w");
    for (longint t = sync_time; t < last_time; t++) begin
      for (int e = 0; e < env.n_elem; e++)
      $fwrite(fd, "%h ", env.model.element_sample(e, env.model.gen, t));
      $fwrite(fd, "\n");
    end
    $fclose(fd);
    fd = $fopen("steer_blocks.txt", "w");
    for (int b = 0; b < env.n_user; b++) begin
      foreach (env.beams.blocks[b][i]) begin
        dln_block_t block = env.beams.blocks[b][i];
        if (block.tag + 16 + 256 > last_time) continue;
        $fwrite(fd, "%0d %0d %0d %0d %0d", b, block.tag, block.epoch, block.trans, block.disc);
        foreach (block.data[s]) $fwrite(fd, " %h", block.data[s]);
        $fwrite(fd, "\n");
      end
    end
    $fclose(fd);
    fd = $fopen("steer_meta.txt", "w");
    $fwrite(fd, "n_elem %0d\nn_user %0d\nsync_time %0d\ncommit_time %0d\n", env.n_elem, env.n_user,
            sync_time, switch_time);
    $fwrite(fd, "cw_beam %0d\ncw_freq %f\ncw_amplitude %f\n", cw_beam, cw_freq, cw_amplitude);
    $fclose(fd);
    dln_report::note("ctl_steer: float comparison follows in check_ctl_steer.py");
  endtask
endclass

`DLN_TEST(ctl_steer)
