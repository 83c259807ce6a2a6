// Mask, re-point and auxiliary switch in one commit test

class adp_combo extends adp_repoint_aux;
  int drop_elem;

  virtual function string name();
    return "adp_combo";
  endfunction

  virtual function bit [31:0] switch_targets();
    return (32'd1 << beam) | (32'd1 << TGT_AUX) | (32'd1 << TGT_MASK);
  endfunction

  // Mask an element that no look direction depends on more than another
  virtual task prepare_switch();
    drop_elem = (env.n_elem > 19) ? 19 : 5;
    env.write_reg(REG_MASK_SHADOW, 32'd1 << drop_elem);
    meta("mask_element", drop_elem);
  endtask

  // The mask restarts every adapting beam, and those the auxiliary switch restarts are zeroed
  virtual function bit restarted(int b);
    return aux_sel[b] != 0;
  endfunction
endclass

`DLN_TEST(adp_combo)
