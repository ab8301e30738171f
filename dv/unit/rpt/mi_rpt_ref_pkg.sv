// =============================================================================
// mi_rpt_ref_pkg.sv : report frame reference
// =============================================================================

package mi_rpt_ref_pkg;

  import mi_pkg::*;

  localparam int TEMPLATE_WORDS = 11;
  localparam int HEADER_OFF = 42;
  localparam int MD_OFF = 58;

  typedef byte unsigned bytes_t[$];
  typedef logic [31:0] template_t[TEMPLATE_WORDS];

  // One's complement sum of 16-bit big-endian words
  function automatic logic [15:0] ones_sum(input bytes_t frame, input int first, input int count);
    int unsigned sum;
    sum = 0;
    for (int i = first; i < first + count; i += 2) begin
      sum += (int'(frame[i]) << 8) | int'(frame[i+1]);
    end
    while (sum > 32'hFFFF) begin
      sum = (sum & 32'hFFFF) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  function automatic void put16(ref bytes_t frame, input int offset, input logic [15:0] value);
    frame[offset]   = value[15:8];
    frame[offset+1] = value[7:0];
  endfunction

  function automatic void put32(ref bytes_t frame, input int offset, input logic [31:0] value);
    for (int b = 0; b < 4; b++) begin
      frame[offset+b] = value[31-8*b-:8];
    end
  endfunction

  // The report frame of one request, with the clone bytes as received
  function automatic bytes_t report(input rpt_req_t req, input bytes_t clone_bytes,
                                    input logic [31:0] seq, input logic [31:0] node_id,
                                    input template_t template_words);
    bytes_t        frame;
    int            clone;
    int            words;
    int            length;
    logic   [15:0] checksum;

    clone  = int'(req.clone_bytes);
    words  = int'(req.md_words);
    length = MD_OFF + 4 * words + clone;
    frame  = {};
    for (int i = 0; i < length; i++) begin
      frame.push_back(8'h00);
    end

    // Template with its lengths and checksums
    for (int i = 0; i < HEADER_OFF; i++) begin
      frame[i] = template_words[i/4][31-8*(i%4)-:8];
    end
    put16(frame, 16, 16'(length - 14));
    put16(frame, 24, 16'h0);
    put16(frame, 38, 16'(length - 34));
    put16(frame, 40, 16'h0);
    checksum = ~ones_sum(frame, 14, 20);
    put16(frame, 24, checksum);

    // Report header, version 2
    put32(frame, HEADER_OFF, {4'd2, req.reasons, 4'(words), 1'b0, 11'(clone)});
    put32(frame, HEADER_OFF + 4, seq);
    put32(frame, HEADER_OFF + 8, node_id);
    put32(frame, HEADER_OFF + 12, {2'b00, req.sb.qid, 10'h0, req.frame_len});

    // Metadata words and the clone
    for (int w = 0; w < words; w++) begin
      put32(frame, MD_OFF + 4 * w, req.md[w]);
    end
    for (int b = 0; b < clone; b++) begin
      frame[MD_OFF+4*words+b] = clone_bytes[b];
    end
    return frame;
  endfunction

endpackage
