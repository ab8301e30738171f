// ============================================================================
// tb_sink.svh : MAC and collector models on the output streams
// ============================================================================

class tb_sink;

  string                       name;
  bit                          count_util;
  bit                          frame_rules;
  int                          ready_pct;
  int unsigned                 rules_checked;

  // Ready for the next cycle, and the one on the bus now
  bit                          ready;
  bit                          ready_now;

  // Previous cycle
  bit                          prev_rst_n;
  bit                          prev_valid;
  bit                          prev_ready;
  logic        [ BUS_BITS-1:0] prev_data;
  logic        [BUS_BYTES-1:0] prev_keep;
  bit                          prev_last;
  bit                          prev_sof;
  bit          [         31:0] prev_side;

  // Frame assembly
  bit                          in_frame;
  bit                          cut;
  tb_out                       current;
  tb_out                       done          [          $];
  longint                      first_valid;
  bit                          waiting_start;
  longint                      first_start;

  // Statistics
  int unsigned                 util_count    [LOCAL_PORTS];
  int unsigned                 cut_frames;
  longint                      last_cut;
  longint                      beats;
  longint                      last_accept;

  function new(string sink_name, bit util, bit frame_port = 1'b0);
    name        = sink_name;
    count_util  = util;
    frame_rules = frame_port;
    ready_pct  = 100;
    ready      = 1'b1;
    ready_now  = 1'b0;
    prev_rst_n = 1'b1;
    last_cut   = -1;
    first_start = -1;
  endfunction

  // A frame cut by a reset waits only for the start beat that drops it
  function bit idle();
    return (!in_frame || cut) && done.size() == 0;
  endfunction

  function void clear_util();
    foreach (util_count[p]) util_count[p] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge: the values of cycle c
  // --------------------------------------------------------------------------
  function void step(longint c, bit rst_n, bit valid, logic [BUS_BITS-1:0] data,
                     logic [BUS_BYTES-1:0] keep, bit last, bit sof, bit [31:0] side);
    bit accepted = valid && ready_now && rst_n;

    // Registered outputs are idle in the cycle after a reset edge
    if (!prev_rst_n && valid) begin
      tb_error($sformatf("%s: valid in the cycle after a reset edge", name));
    end

    // Payload held while not accepted. The ports close in the first cycle
    // of a reset, which drops the valid.
    if (rst_n && prev_rst_n && prev_valid && !prev_ready) begin
      if (!valid) begin
        tb_error($sformatf("%s: valid dropped before the beat was accepted", name));
      end else if (data !== prev_data || keep !== prev_keep || last !== prev_last ||
                   sof !== prev_sof || side !== prev_side) begin
        tb_error($sformatf("%s: payload changed while waiting for ready", name));
      end
    end

    if (valid && rst_n && !waiting_start && sof && !in_frame) begin
      waiting_start = 1'b1;
      first_valid   = c;
    end
    if (valid && rst_n && sof && first_start < 0) begin
      first_start = c;
    end
    if ($isunknown(
            valid
        ) || (valid && ($isunknown(
            keep
        ) || $isunknown(
            last
        ) || $isunknown(
            sof
        )))) begin
      tb_error($sformatf("%s: control output unknown", name));
    end

    if (accepted) begin
      take(c, data, keep, last, sof, side);
    end

    // A reset drops the frame in flight, so nothing of it is awaited
    if (!rst_n && in_frame) begin
      in_frame = 1'b0;
      cut      = 1'b1;
      cut_frames++;
      last_cut = c;
    end
    if (!rst_n) begin
      waiting_start = 1'b0;
      first_start   = -1;
    end

    prev_rst_n = rst_n;
    prev_valid = valid;
    prev_ready = ready_now;
    prev_data  = data;
    prev_keep  = keep;
    prev_last  = last;
    prev_sof   = sof;
    prev_side  = side;

    ready      = (ready_pct >= 100) || ($urandom_range(99) < ready_pct);
    ready_now  = ready;
  endfunction

  function void take(longint c, logic [BUS_BITS-1:0] data, logic [BUS_BYTES-1:0] keep, bit last,
                     bit sof, bit [31:0] side);
    int bytes = popcount(keep);
    beats++;
    last_accept = c;

    // Start of frame
    if (sof) begin
      if (in_frame) begin
        tb_error($sformatf("%s: start beat inside a frame", name));
      end
      current             = new();
      current.eg_port     = side[15:0];
      current.qid         = side[21:16];
      current.collector   = side[27:26];
      current.first_cycle = c;
      current.first_valid = waiting_start ? first_valid : c;
      in_frame            = 1'b1;
      cut                 = 1'b0;
      waiting_start       = 1'b0;
    end else if (!in_frame) begin
      tb_error($sformatf("%s: beat without a start beat %s", name,
                         cut ? "first after a reset" : "outside a frame"));
      cut = 1'b0;
      return;
    end

    // Keep shape
    if (!last && keep !== '1) begin
      tb_error($sformatf("%s: keep %h not full on a beat before the last", name, keep));
    end
    if (last && (bytes == 0 || keep !== ((BUS_BYTES'(1) << bytes) - BUS_BYTES'(1)))) begin
      tb_error($sformatf("%s: last keep %h not a run from byte 0", name, keep));
    end
    for (int i = 0; i < BUS_BYTES; i++) begin
      if (keep[i]) begin
        if ($isunknown(data[8*i+:8])) begin
          tb_error($sformatf("%s: unknown data in byte %0d", name, i));
        end
        current.bytes.push_back(data[8*i+:8]);
      end
    end
    if (frame_rules) begin
      check_frame_rules(data, keep, last, sof, side);
      rules_checked++;
    end
    if (count_util) begin
      util_count[current.eg_port[2:0]] += bytes;
    end

    if (last) begin
      current.err        = side[24];
      current.last_cycle = c;
      done.push_back(current);
      in_frame = 1'b0;
    end
  endfunction

  // Zero data outside the keep, sideband only on its own beat
  function void check_frame_rules(logic [BUS_BITS-1:0] data, logic [BUS_BYTES-1:0] keep, bit last,
                                  bit sof, bit [31:0] side);
    for (int i = 0; i < BUS_BYTES; i++) begin
      if (!keep[i] && data[8*i+:8] !== 8'h00) begin
        tb_error($sformatf("%s: byte %0d outside the keep is %h, not zero", name, i,
                           data[8*i+:8]));
        break;
      end
    end
    if (!sof && side[21:0] != '0) begin
      tb_error($sformatf("%s: egress port %h and queue %h after the first beat", name,
                         side[15:0], side[21:16]));
    end
    if (!last && side[24]) begin
      tb_error($sformatf("%s: error flag before the last beat", name));
    end
  endfunction

endclass
