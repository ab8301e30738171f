// =============================================================================
// mi_dep_csum.sv : incremental IPv4, UDP and TCP checksum update
// =============================================================================

module mi_dep_csum
  import mi_pkg::*;
  import mi_dep_pkg::*;
(
    input  logic                              i_clk,
    // Stage 1: received window and headers
    input  window_t                           i_window,
    input  dep_hdr_t [    NUM_INST-1:0]       i_hdr,
    input  logic     [  HALF_IDX_W-1:0]       i_shim_half,
    input  logic     [     WORDS_W-1:0]       i_ins_words,
    input  logic     [MD_MAX_WORDS-1:0][31:0] i_md,
    input  logic                              i_strip,
    input  logic     [  HALF_POS_W-1:0]       i_block_end,
    input  logic     [      HALF_W-1:0]       i_body_sum,
    // Stage 2: window after write-back, telemetry fields and lengths
    input  window_t                           i_edited,
    // Stage 6: window with the new checksums
    output window_t                           o_window
);

  localparam logic [HALF_W-1:0] ONES = '1;
  localparam int EXTRA = 2;

  typedef logic [NUM_INST-1:0][NUM_INST-1:0] pairs_t;
  typedef logic [NUM_INST-1:0][HALF_W-1:0] inst_halves_t;
  typedef logic [NUM_INST-1:0][HALF_POS_W-1:0] inst_pos_t;
  typedef logic [NUM_INST-1:0][WIN_HALVES-1:0] inst_masks_t;

  // ===========================================================================
  // Position helpers
  // ===========================================================================
  function automatic logic [WIN_HALVES-1:0] below(input logic [HALF_POS_W-1:0] pos);
    return pos[HALF_POS_W-1] ? '1 : (WIN_HALVES'(1) << pos[HALF_IDX_W-1:0]) - 1'b1;
  endfunction

  function automatic logic [WIN_HALVES-1:0] span(input logic [HALF_POS_W-1:0] first,
                                                 input logic [HALF_POS_W-1:0] limit);
    return ~below(first) & below(limit);
  endfunction

  function automatic logic [WIN_HALVES-1:0] hot(input logic [HALF_POS_W-1:0] pos);
    return span(pos, pos + 1'b1);
  endfunction

  // A changed word adds a nonzero term unless it went from 0xFFFF to zero
  function automatic logic nonzero_change(input logic [HALF_W-1:0] old_value,
                                          input logic [HALF_W-1:0] new_value);
    return (new_value != old_value) && !(old_value == ONES && new_value == '0);
  endfunction

  // An update with a nonzero term gives 0x0000 to 0xFFFE, never 0xFFFF
  function automatic logic [HALF_W-1:0] nonneg(input logic [HALF_W-1:0] value);
    return (value == ONES) ? '0 : value;
  endfunction

  function automatic pairs_t transpose(input pairs_t pairs);
    pairs_t flipped;
    for (int j = 0; j < NUM_INST; j++) begin
      for (int k = 0; k < NUM_INST; k++) begin
        flipped[k][j] = pairs[j][k];
      end
    end
    return flipped;
  endfunction

  // Nearest marked header on one side of each header, where side[k][p] says
  // that header p lies on that side of header k
  function automatic pairs_t nearest(input logic [NUM_INST-1:0] marked, input pairs_t side);
    pairs_t nearest_side;
    pairs_t flipped;
    flipped = transpose(side);
    for (int k = 0; k < NUM_INST; k++) begin
      for (int p = 0; p < NUM_INST; p++) begin
        nearest_side[k][p] = marked[p] && side[k][p] && !(|(marked & side[k] & flipped[p]));
      end
    end
    return nearest_side;
  endfunction

  // ===========================================================================
  // Stage 1: inserted words
  // ===========================================================================
  logic [2*MD_MAX_WORDS-1:0][HALF_W-1:0] ins_halves;
  logic [        HALF_W-1:0]             ins_sum;
  logic [        HALF_W-1:0]             ins_carry;
  logic                                  ins_nonzero;
  logic                                  inserting;

  always_comb begin
    ins_nonzero = 1'b0;
    for (int w = 0; w < MD_MAX_WORDS; w++) begin
      logic [31:0] word;
      word              = (WORDS_W'(w) < i_ins_words) ? i_md[w] : '0;
      ins_halves[2*w]   = word[31:16];
      ins_halves[2*w+1] = word[15:0];
      ins_nonzero |= word != '0;
    end
  end

  assign inserting = i_ins_words != '0;

  mi_csa #(
      .TERMS(2 * MD_MAX_WORDS)
  ) u_ins_csa (
      .i_terms(ins_halves),
      .o_sum  (ins_sum),
      .o_carry(ins_carry)
  );

  // ===========================================================================
  // Stage 1: header lengths, checksum fields, pseudo-header source
  // ===========================================================================
  halves_t                     received;
  logic         [NUM_INST-1:0] ip_hdr;
  inst_pos_t                   hdr_end;
  inst_pos_t                   csum_pos;
  inst_halves_t                rx_csum;
  pairs_t                      after;
  pairs_t                      pseudo;
  logic         [NUM_INST-1:0] covers;

  assign received = to_halves(i_window);

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      logic [HALF_POS_W-1:0] start;
      logic [           3:0] ihl;
      start       = {1'b0, i_hdr[i].half};
      ihl         = i_window[{i_hdr[i].half, 1'b0}][3:0];
      hdr_end[i]  = start + HALF_POS_W'({ihl, 1'b0});
      ip_hdr[i]   = i_hdr[i].ipv4 || i_hdr[i].ipv6;
      csum_pos[i] = start;
      if (i_hdr[i].ipv4) begin
        csum_pos[i] = start + HALF_POS_W'(IPV4_CSUM_HALF);
      end else if (i_hdr[i].udp) begin
        csum_pos[i] = start + HALF_POS_W'(UDP_CSUM_HALF);
      end else if (i_hdr[i].tcp) begin
        csum_pos[i] = start + HALF_POS_W'(TCP_CSUM_HALF);
      end
      rx_csum[i] = csum_pos[i][HALF_POS_W-1] ? '0 : received[csum_pos[i][HALF_IDX_W-1:0]];
      covers[i]  = (inserting || i_strip) && (i_hdr[i].half < i_shim_half);
    end
  end

  // Header pairs, j behind k
  always_comb begin
    for (int j = 0; j < NUM_INST; j++) begin
      for (int k = 0; k < NUM_INST; k++) begin
        after[j][k] = i_hdr[j].half > i_hdr[k].half;
      end
    end
  end

  // Nearest IP header in front of each header
  assign pseudo = nearest(ip_hdr, after);

  // Block halves that a stripped frame loses from its window
  logic [WIN_HALVES-1:0] removed;

  assign removed = i_strip ? span({1'b0, i_shim_half}, i_block_end) : '0;

  // ===========================================================================
  // Stage 1 to 2 registers
  // ===========================================================================
  halves_t                       s2_received_r;
  dep_hdr_t     [  NUM_INST-1:0] s2_hdr_r;
  inst_pos_t                     s2_hdr_end_r;
  inst_pos_t                     s2_csum_pos_r;
  inst_halves_t                  s2_rx_csum_r;
  pairs_t                        s2_after_r;
  pairs_t                        s2_pseudo_r;
  logic         [  NUM_INST-1:0] s2_covers_r;
  logic         [    HALF_W-1:0] s2_ins_sum_r;
  logic         [    HALF_W-1:0] s2_ins_carry_r;
  logic                          s2_ins_nonzero_r;
  logic                          s2_strip_r;
  logic         [WIN_HALVES-1:0] s2_removed_r;
  logic         [    HALF_W-1:0] s2_body_sum_r;

  always_ff @(posedge i_clk) begin
    s2_received_r    <= received;
    s2_hdr_r         <= i_hdr;
    s2_hdr_end_r     <= hdr_end;
    s2_csum_pos_r    <= csum_pos;
    s2_rx_csum_r     <= rx_csum;
    s2_after_r       <= after;
    s2_pseudo_r      <= pseudo;
    s2_covers_r      <= covers;
    s2_ins_sum_r     <= ins_sum;
    s2_ins_carry_r   <= ins_carry;
    s2_ins_nonzero_r <= ins_nonzero;
    s2_strip_r       <= i_strip;
    s2_removed_r     <= removed;
    s2_body_sum_r    <= i_body_sum;
  end

  // ===========================================================================
  // Stage 2: word deltas and the words each checksum covers
  // ===========================================================================
  // A removed word counts as changed to zero. The removed words past the
  // window come as one sum, which is negated like the words themselves.
  // Summing the deltas of an inner IPv4 header together with its new
  // checksum gives the delta of that checksum field alone, so outer L4 sums
  // leave out IPv4 header words and keep the field. The change flags for a
  // zero result cannot take that shortcut and cover every word.
  halves_t                                              edited;
  halves_t                                              delta;
  logic         [WIN_HALVES-1:0]                        changed;
  logic         [  NUM_INST-1:0]                        upd_ipv4;
  logic         [  NUM_INST-1:0]                        upd_l4;
  logic         [WIN_HALVES-1:0]                        all_csum;
  logic         [WIN_HALVES-1:0]                        ipv4_body;
  inst_masks_t                                          addr_mask;
  inst_masks_t                                          len_hot;
  inst_masks_t                                          sum_mask;
  inst_masks_t                                          change_mask;
  logic         [  NUM_INST-1:0][EXTRA-1:0][HALF_W-1:0] extra;
  inst_halves_t                                         held_csum;
  pairs_t                                               prev;
  logic         [    HALF_W-1:0]                        ins_total;

  assign edited    = to_halves(i_edited);
  assign ins_total = add_ones(s2_ins_sum_r, s2_ins_carry_r);

  always_comb begin
    for (int q = 0; q < WIN_HALVES; q++) begin
      delta[q]   = s2_removed_r[q] ? ~s2_received_r[q] : add_ones(edited[q], ~s2_received_r[q]);
      changed[q] = nonzero_change(s2_received_r[q], s2_removed_r[q] ? '0 : edited[q]);
    end
  end

  always_comb begin
    all_csum  = '0;
    ipv4_body = '0;
    for (int i = 0; i < NUM_INST; i++) begin
      logic [HALF_POS_W-1:0] start;
      start       = {1'b0, s2_hdr_r[i].half};
      upd_ipv4[i] = s2_hdr_r[i].ipv4;
      upd_l4[i]   = s2_hdr_r[i].tcp || (s2_hdr_r[i].udp && s2_rx_csum_r[i] != '0);
      if (upd_ipv4[i] || upd_l4[i]) begin
        all_csum |= hot(s2_csum_pos_r[i]);
      end
      if (upd_ipv4[i]) begin
        ipv4_body |= span(start, s2_hdr_end_r[i]) & ~hot(s2_csum_pos_r[i]);
      end
      addr_mask[i] = '0;
      len_hot[i]   = '0;
      if (s2_hdr_r[i].ipv4) begin
        addr_mask[i] =
            span(start + HALF_POS_W'(IPV4_ADDR_HALF), start + HALF_POS_W'(IPV4_ADDR_END));
        len_hot[i] = hot(start + HALF_POS_W'(IPV4_LEN_HALF));
      end else if (s2_hdr_r[i].ipv6) begin
        addr_mask[i] =
            span(start + HALF_POS_W'(IPV6_ADDR_HALF), start + HALF_POS_W'(IPV6_ADDR_END));
        len_hot[i] = hot(start + HALF_POS_W'(IPV6_LEN_HALF));
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      logic [HALF_POS_W-1:0] start;
      logic [WIN_HALVES-1:0] from_start;
      logic [WIN_HALVES-1:0] pseudo_words;
      logic [HALF_POS_W-1:0] len_pos;
      start        = {1'b0, s2_hdr_r[k].half};
      from_start   = ~below(start);
      pseudo_words = '0;
      for (int p = 0; p < NUM_INST; p++) begin
        if (s2_pseudo_r[k][p]) begin
          pseudo_words |= addr_mask[p] | (s2_hdr_r[k].tcp ? len_hot[p] : '0);
        end
      end
      sum_mask[k] = '0;
      change_mask[k] = '0;
      if (upd_ipv4[k]) begin
        sum_mask[k] = span(start, s2_hdr_end_r[k]) & ~hot(s2_csum_pos_r[k]);
        change_mask[k] = sum_mask[k];
      end else if (upd_l4[k]) begin
        sum_mask[k] = (from_start & ~hot(s2_csum_pos_r[k]) & ~ipv4_body) | pseudo_words;
        change_mask[k] = (from_start & ~all_csum) | pseudo_words;
      end
      held_csum[k] = s2_csum_pos_r[k][HALF_POS_W-1] ? '0 : edited[s2_csum_pos_r[k][HALF_IDX_W-1:0]];

      // UDP length counts again in the pseudo-header
      len_pos = start + HALF_POS_W'(UDP_LEN_HALF);
      extra[k][0] = '0;
      if (upd_l4[k] && s2_hdr_r[k].udp && !len_pos[HALF_POS_W-1]) begin
        extra[k][0] = delta[len_pos[HALF_IDX_W-1:0]];
      end
      extra[k][1] = '0;
      if (upd_l4[k] && s2_covers_r[k]) begin
        extra[k][1] = s2_strip_r ? ~s2_body_sum_r : ins_total;
      end
    end
  end

  // Next updated L4 header behind each header
  assign prev = nearest(upd_l4, transpose(s2_after_r));

  // ===========================================================================
  // Stage 2 to 3 registers
  // ===========================================================================
  halves_t                                              s3_delta_r;
  logic         [WIN_HALVES-1:0]                        s3_changed_r;
  inst_masks_t                                          s3_sum_mask_r;
  inst_masks_t                                          s3_change_mask_r;
  logic         [  NUM_INST-1:0][EXTRA-1:0][HALF_W-1:0] s3_extra_r;
  inst_halves_t                                         s3_held_csum_r;
  inst_halves_t                                         s3_rx_csum_r;
  inst_pos_t                                            s3_csum_pos_r;
  logic         [  NUM_INST-1:0]                        s3_upd_ipv4_r;
  logic         [  NUM_INST-1:0]                        s3_upd_l4_r;
  logic         [  NUM_INST-1:0]                        s3_udp_r;
  logic         [  NUM_INST-1:0]                        s3_ins_hit_r;
  pairs_t                                               s3_after_r;
  pairs_t                                               s3_prev_r;
  window_t                                              s3_edited_r;

  always_ff @(posedge i_clk) begin
    s3_delta_r       <= delta;
    s3_changed_r     <= changed;
    s3_sum_mask_r    <= sum_mask;
    s3_change_mask_r <= change_mask;
    s3_extra_r       <= extra;
    s3_held_csum_r   <= held_csum;
    s3_rx_csum_r     <= s2_rx_csum_r;
    s3_csum_pos_r    <= s2_csum_pos_r;
    s3_upd_ipv4_r    <= upd_ipv4;
    s3_upd_l4_r      <= upd_l4;
    s3_after_r       <= s2_after_r;
    s3_prev_r        <= prev;
    s3_edited_r      <= i_edited;
    for (int i = 0; i < NUM_INST; i++) begin
      s3_udp_r[i]     <= s2_hdr_r[i].udp;
      s3_ins_hit_r[i] <= upd_l4[i] && s2_covers_r[i] && (s2_strip_r || s2_ins_nonzero_r);
    end
  end

  // ===========================================================================
  // Stage 3: masked sums
  // ===========================================================================
  inst_halves_t                s4_sum_r;
  inst_halves_t                s4_carry_r;
  logic         [NUM_INST-1:0] s4_any_change_r;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_tree
    mi_dep_csum_tree #(
        .EXTRA(EXTRA)
    ) u_tree (
        .i_clk        (i_clk),
        .i_delta      (s3_delta_r),
        .i_mask       (s3_sum_mask_r[i]),
        .i_extra      (s3_extra_r[i]),
        .i_changed    (s3_changed_r),
        .i_change_mask(s3_change_mask_r[i]),
        .o_sum        (s4_sum_r[i]),
        .o_carry      (s4_carry_r[i]),
        .o_changed    (s4_any_change_r[i])
    );
  end

  inst_halves_t                s4_held_csum_r;
  inst_halves_t                s4_rx_csum_r;
  inst_pos_t                   s4_csum_pos_r;
  logic         [NUM_INST-1:0] s4_upd_ipv4_r;
  logic         [NUM_INST-1:0] s4_upd_l4_r;
  logic         [NUM_INST-1:0] s4_udp_r;
  logic         [NUM_INST-1:0] s4_ins_hit_r;
  pairs_t                      s4_after_r;
  pairs_t                      s4_prev_r;
  window_t                     s4_edited_r;

  always_ff @(posedge i_clk) begin
    s4_held_csum_r <= s3_held_csum_r;
    s4_rx_csum_r   <= s3_rx_csum_r;
    s4_csum_pos_r  <= s3_csum_pos_r;
    s4_upd_ipv4_r  <= s3_upd_ipv4_r;
    s4_upd_l4_r    <= s3_upd_l4_r;
    s4_udp_r       <= s3_udp_r;
    s4_ins_hit_r   <= s3_ins_hit_r;
    s4_after_r     <= s3_after_r;
    s4_prev_r      <= s3_prev_r;
    s4_edited_r    <= s3_edited_r;
  end

  // ===========================================================================
  // Stage 4: sums, IPv4 results, partial L4 results
  // ===========================================================================
  // An L4 checksum moves by its own sum less the sum of the next updated L4
  // header behind it, whose new checksum cancels everything it covers. Its
  // new value is held - own + next, formed here and in stage 5.
  inst_halves_t                total;
  inst_halves_t                ipv4_value;
  inst_halves_t                partial;
  logic         [NUM_INST-1:0] ipv4_zero;
  logic         [NUM_INST-1:0] held_ones;

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      total[i]      = add_ones(s4_sum_r[i], s4_carry_r[i]);
      partial[i]    = add_ones(s4_held_csum_r[i], ~total[i]);
      ipv4_value[i] = nonneg(partial[i]);
      held_ones[i]  = s4_held_csum_r[i] == ONES;
      ipv4_zero[i]  = held_ones[i] && !s4_any_change_r[i];
    end
  end

  inst_halves_t                s5_total_r;
  inst_halves_t                s5_partial_r;
  inst_halves_t                s5_ipv4_value_r;
  logic         [NUM_INST-1:0] s5_ipv4_zero_r;
  logic         [NUM_INST-1:0] s5_held_ones_r;
  logic         [NUM_INST-1:0] s5_any_change_r;
  inst_halves_t                s5_rx_csum_r;
  inst_pos_t                   s5_csum_pos_r;
  logic         [NUM_INST-1:0] s5_upd_ipv4_r;
  logic         [NUM_INST-1:0] s5_upd_l4_r;
  logic         [NUM_INST-1:0] s5_udp_r;
  logic         [NUM_INST-1:0] s5_ins_hit_r;
  pairs_t                      s5_after_r;
  pairs_t                      s5_prev_r;
  window_t                     s5_edited_r;

  always_ff @(posedge i_clk) begin
    s5_total_r      <= total;
    s5_partial_r    <= partial;
    s5_ipv4_value_r <= ipv4_value;
    s5_ipv4_zero_r  <= ipv4_zero;
    s5_held_ones_r  <= held_ones;
    s5_any_change_r <= s4_any_change_r;
    s5_rx_csum_r    <= s4_rx_csum_r;
    s5_csum_pos_r   <= s4_csum_pos_r;
    s5_upd_ipv4_r   <= s4_upd_ipv4_r;
    s5_upd_l4_r     <= s4_upd_l4_r;
    s5_udp_r        <= s4_udp_r;
    s5_ins_hit_r    <= s4_ins_hit_r;
    s5_after_r      <= s4_after_r;
    s5_prev_r       <= s4_prev_r;
    s5_edited_r     <= s4_edited_r;
  end

  // ===========================================================================
  // Stage 5: L4 values and change flags
  // ===========================================================================
  // The update gives 0xFFFF only when every term of the sum is zero. For an
  // L4 header that depends on whether the checksum fields behind it changed
  // with nonzero terms, which each header reports for both of its outcomes.
  inst_halves_t                l4_value;
  inst_halves_t                ipv4_final;
  logic         [NUM_INST-1:0] ipv4_moved;
  logic         [NUM_INST-1:0] moves_if_value;
  logic         [NUM_INST-1:0] moves_if_ones;
  logic         [NUM_INST-1:0] zero_base;

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      logic [HALF_W-1:0] next_total;
      next_total = '0;
      for (int j = 0; j < NUM_INST; j++) begin
        next_total |= s5_prev_r[i][j] ? s5_total_r[j] : '0;
      end
      l4_value[i] = nonneg(add_ones(s5_partial_r[i], next_total));
      if (s5_udp_r[i] && l4_value[i] == '0) begin
        l4_value[i] = ONES;
      end
      ipv4_final[i]     = s5_ipv4_zero_r[i] ? ONES : s5_ipv4_value_r[i];
      ipv4_moved[i]     = s5_upd_ipv4_r[i] && nonzero_change(s5_rx_csum_r[i], ipv4_final[i]);
      moves_if_value[i] = nonzero_change(s5_rx_csum_r[i], l4_value[i]);
      moves_if_ones[i]  = s5_rx_csum_r[i] != ONES;
    end
    for (int k = 0; k < NUM_INST; k++) begin
      logic inner_moved;
      inner_moved = 1'b0;
      for (int i = 0; i < NUM_INST; i++) begin
        inner_moved |= ipv4_moved[i] && s5_after_r[i][k];
      end
      zero_base[k] = s5_held_ones_r[k] && !s5_any_change_r[k] && !s5_ins_hit_r[k] && !inner_moved;
    end
  end

  inst_halves_t                s6_l4_value_r;
  inst_halves_t                s6_ipv4_final_r;
  logic         [NUM_INST-1:0] s6_moves_if_value_r;
  logic         [NUM_INST-1:0] s6_moves_if_ones_r;
  logic         [NUM_INST-1:0] s6_zero_base_r;
  inst_pos_t                   s6_csum_pos_r;
  logic         [NUM_INST-1:0] s6_upd_ipv4_r;
  logic         [NUM_INST-1:0] s6_upd_l4_r;
  pairs_t                      s6_after_r;
  window_t                     s6_edited_r;

  always_ff @(posedge i_clk) begin
    s6_l4_value_r       <= l4_value;
    s6_ipv4_final_r     <= ipv4_final;
    s6_moves_if_value_r <= moves_if_value;
    s6_moves_if_ones_r  <= moves_if_ones;
    s6_zero_base_r      <= zero_base;
    s6_csum_pos_r       <= s5_csum_pos_r;
    s6_upd_ipv4_r       <= s5_upd_ipv4_r;
    s6_upd_l4_r         <= s5_upd_l4_r;
    s6_after_r          <= s5_after_r;
    s6_edited_r         <= s5_edited_r;
  end

  // ===========================================================================
  // Stage 6: zero results and the new fields
  // ===========================================================================
  // Walking outwards, the headers behind a header sum to zero only while
  // each of them did, so the chain reduces to an AND of one flag per header.
  inst_halves_t                final_csum;
  logic         [NUM_INST-1:0] stays_zero;
  halves_t                     updated;

  always_comb begin
    for (int j = 0; j < NUM_INST; j++) begin
      stays_zero[j] = s6_zero_base_r[j] ? !s6_moves_if_ones_r[j] : !s6_moves_if_value_r[j];
    end
    for (int k = 0; k < NUM_INST; k++) begin
      logic all_zero;
      all_zero = s6_zero_base_r[k];
      for (int j = 0; j < NUM_INST; j++) begin
        all_zero &= !(s6_upd_l4_r[j] && s6_after_r[j][k]) || stays_zero[j];
      end
      final_csum[k] = s6_upd_ipv4_r[k] ? s6_ipv4_final_r[k] : (all_zero ? ONES : s6_l4_value_r[k]);
    end
  end

  always_comb begin
    updated = to_halves(s6_edited_r);
    for (int i = 0; i < NUM_INST; i++) begin
      if ((s6_upd_ipv4_r[i] || s6_upd_l4_r[i]) && !s6_csum_pos_r[i][HALF_POS_W-1]) begin
        updated[s6_csum_pos_r[i][HALF_IDX_W-1:0]] = final_csum[i];
      end
    end
  end

  assign o_window = from_halves(updated);

endmodule
