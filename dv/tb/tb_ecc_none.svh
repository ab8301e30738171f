// ============================================================================
// tb_ecc_none.svh : bit flips refused where no RAM array is visible
// ============================================================================
// Included in tb_top in place of tb_ecc_paths.svh for the netlist build of
// make gate, whose table RAMs are not at the paths of the RTL.

function automatic void ecc_apply_flips();
  while (ecc_flips.size() > 0) begin
    ecc_flip_t flip = ecc_flips.pop_front();
    tb_error($sformatf("no RAM %0d way %0d in this build", flip.ram, flip.way));
    ecc_flips_done++;
  end
endfunction

always @(posedge clk) begin
  #1;
  ecc_apply_flips();
end
