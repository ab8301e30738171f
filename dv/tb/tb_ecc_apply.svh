// ============================================================================
// tb_ecc_apply.svh : bit-flip requests and the table word watch
// ============================================================================
// Included in tb_top after tb_ecc_paths.svh or tb_ecc_reduced.svh, which give
// ecc_flip_bit and ecc_peek for the RAMs of their build.

function automatic void ecc_apply_flips();
  while (ecc_flips.size() > 0) begin
    ecc_flip_t flip = ecc_flips.pop_front();
    if (!ecc_flip_bit(flip.ram, flip.way, flip.word, flip.bit_a) ||
        (flip.bit_b >= 0 && !ecc_flip_bit(flip.ram, flip.way, flip.word, flip.bit_b))) begin
      tb_error($sformatf("no RAM %0d way %0d in this build", flip.ram, flip.way));
    end
    ecc_flips_done++;
  end
endfunction

// ============================================================================
// Table word watch
// ============================================================================
function automatic void ecc_watch_step();
  bit [ECC_WATCH_WIDTH-1:0] value;
  if (!ecc_watch_on) return;
  value = ecc_peek(ecc_watch_ram, ecc_watch_way, ecc_watch_word);
  if (ecc_watch_primed && value != ecc_watch_value && ecc_watch_change < 0) begin
    ecc_watch_change = cycle;
  end
  ecc_watch_primed = 1'b1;
endfunction

function automatic void ecc_watch_rebase();
  if (ecc_watch_on) ecc_watch_value = ecc_peek(ecc_watch_ram, ecc_watch_way, ecc_watch_word);
endfunction

// Requests of the test, applied between two clock edges. The watch samples
// before the flips and takes the flipped word as its reference, so it sees
// writes only.
always @(posedge clk) begin
  #1;
  ecc_watch_step();
  ecc_apply_flips();
  ecc_watch_rebase();
end
