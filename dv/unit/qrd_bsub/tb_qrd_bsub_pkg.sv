// Back-substitution test classes

package tb_qrd_bsub_pkg;

  // One captured problem and its float solution
  class bsub_problem;
    int n_aux;
    int diag[];
    int off_re[];
    int off_im[];
    int z_re[];
    int z_im[];
    bit held;
    bit selected[];
    real want_re[];
    real want_im[];
    real bound_re[];
    real bound_im[];
    int ideal_re[];
    int ideal_im[];
    bit in_bias[];

    function new(input int n_aux);
      this.n_aux = n_aux;
      diag = new[n_aux];
      off_re = new[n_aux * (n_aux - 1)];
      off_im = new[n_aux * (n_aux - 1)];
      z_re = new[n_aux];
      z_im = new[n_aux];
      selected = new[n_aux];
      want_re = new[n_aux];
      want_im = new[n_aux];
      bound_re = new[n_aux];
      bound_im = new[n_aux];
      ideal_re = new[n_aux];
      ideal_im = new[n_aux];
      in_bias = new[n_aux];
    endfunction

    // Read the R and E lines of one problem
    function bit read(input int fd);
      string tag;
      int code;
      int value;
      for (int i = 0; i < n_aux; i++) begin
        code = $fscanf(fd, " %s %d", tag, diag[i]);
        if (code != 2 || tag != "R") return 1'b0;
        for (int k = 0; k < n_aux - 1; k++) begin
          code = $fscanf(fd, " %d %d", off_re[i*(n_aux-1)+k], off_im[i*(n_aux-1)+k]);
          if (code != 2) return 1'b0;
        end
        code = $fscanf(fd, " %d %d", z_re[i], z_im[i]);
        if (code != 2) return 1'b0;
      end
      code = $fscanf(fd, " %s %d", tag, value);
      if (code != 2 || tag != "E") return 1'b0;
      held = value != 0;
      for (int a = 0; a < n_aux; a++) begin
        int flag;
        int bias;
        code = $fscanf(
            fd,
            " %s %d %f %f %f %f %d %d %d",
            tag,
            flag,
            want_re[a],
            want_im[a],
            bound_re[a],
            bound_im[a],
            ideal_re[a],
            ideal_im[a],
            bias
        );
        if (code != 9 || tag != "W") return 1'b0;
        selected[a] = flag != 0;
        in_bias[a]  = bias != 0;
      end
      return 1'b1;
    endfunction
  endclass

  // Two problems solved together, with their place in the schedule
  class bsub_pair;
    int index;
    int beam;
    int pair;
    int aux_sel;
    int r_floor;
    int gap;
    int reset;
    int reset_at;
    int reset_len;
    longint start_edge;
    bit seen[2];
    bsub_problem problem[2];

    function bit read(input int fd, input int n_aux);
      string tag;
      int code;
      int flag;
      code = $fscanf(
          fd,
          " %s %d %d %d %d %d %d %d %d",
          tag,
          beam,
          pair,
          aux_sel,
          r_floor,
          gap,
          flag,
          reset_at,
          reset_len
      );
      if (code != 9 || tag != "P") return 1'b0;
      reset = flag;
      seen  = '{1'b0, 1'b0};
      for (int s = 0; s < 2; s++) begin
        problem[s] = new(n_aux);
        if (!problem[s].read(fd)) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // Running sums of one weight part
  class bsub_mean;
    longint count;
    real sum;
    real sum_sq;

    function new();
      count = 0;
      sum = 0.0;
      sum_sq = 0.0;
    endfunction

    function void add(input real value);
      count++;
      sum += value;
      sum_sq += value * value;
    endfunction

    function real mean();
      return count > 0 ? sum / count : 0.0;
    endfunction

    // Standard error of the mean
    function real std_error();
      real spread;
      if (count < 2) return 1.0e9;
      spread = sum_sq / count - mean() * mean();
      return spread > 0.0 ? $sqrt(spread / count) : 0.0;
    endfunction
  endclass

endpackage
