// ============================================================================
// tb_test_reduced.svh : header classes and parser sizes of the reduced build
// ============================================================================
// Included in the body of class tb_test.

  localparam bit [15:0] PG_STRIDE = 16'h0020;
  localparam bit [15:0] PG_NEXT = 16'h0010;
  localparam bit [15:0] PG_CMAP = 16'h0800;
  localparam bit [15:0] PG_INIT = 16'h0900;

  // ==========================================================================
  // Parse bank registers of the configured sizes
  // ==========================================================================
  // One access to the inactive bank, with the model's response held to the
  // one the specification gives for the configuration
  task bank_touch(bit write, bit [15:0] addr, bit [31:0] data, bit [1:0] resp,
                  bit [31:0] rdata = '0);
    tb_axil_req req = write ? env.axil.write(addr, data) : env.axil.read(addr);
    wait_req(req);
    if (req.model_resp != resp || (!write && req.model_data != rdata)) begin
      tb_error($sformatf("model %s 0x%04h: resp %0d data 0x%08h, expected resp %0d data 0x%08h",
                         write ? "write" : "read", addr, req.model_resp, req.model_data, resp,
                         rdata));
    end
  endtask

  // Entries and containers past the configured counts are outside the map,
  // and the instance fields keep only the bits of the configured instances
  task check_bank_map(bit [15:0] base_addr);
    bit [15:0] last_entry = base_addr + 16'(mi_pkg::PG_ENTRIES - 1) * PG_STRIDE;
    bit [15:0] past_entry = base_addr + 16'(mi_pkg::PG_ENTRIES) * PG_STRIDE;
    bit [15:0] last_cont = base_addr + PG_CMAP + 16'(4 * (mi_pkg::NUM_CONT - 1));
    bit [31:0] next_bits = mi_pkg::NUM_INST == 8 ? 32'h77FF_FFFF : 32'h7FFF_FFFF;
    bit [31:0] cmap_bits = mi_pkg::NUM_INST == 8 ? 32'h8000_1FFF : 32'h8000_3FFF;

    bank_touch(1'b1, last_entry + PG_NEXT, '1, RESP_OKAY);
    bank_touch(1'b0, last_entry + PG_NEXT, '0, RESP_OKAY, next_bits);
    bank_touch(1'b1, last_entry + PG_NEXT, '0, RESP_OKAY);
    bank_touch(1'b0, last_entry + 16'h18, '0, RESP_OKAY);
    bank_touch(1'b1, last_cont, '1, RESP_OKAY);
    bank_touch(1'b0, last_cont, '0, RESP_OKAY, cmap_bits);
    bank_touch(1'b1, last_cont, '0, RESP_OKAY);
    if (mi_pkg::PG_ENTRIES < 64) begin
      bank_touch(1'b1, past_entry, '1, RESP_SLVERR);
      bank_touch(1'b0, past_entry, '0, RESP_SLVERR);
      bank_touch(1'b1, past_entry + PG_NEXT, '1, RESP_SLVERR);
      bank_touch(1'b0, base_addr + PG_CMAP - 16'h4, '0, RESP_SLVERR);
    end
    if (mi_pkg::NUM_CONT < 64) begin
      bank_touch(1'b1, last_cont + 16'h4, '1, RESP_SLVERR);
      bank_touch(1'b0, last_cont + 16'h4, '0, RESP_SLVERR);
      bank_touch(1'b0, base_addr + PG_CMAP + 16'h0FC, '0, RESP_SLVERR);
    end
  endtask

  // ==========================================================================
  // Step limit
  // ==========================================================================
  // Each VLAN tag takes one step as a 4-byte header with the Ethernet state
  // again behind it, so a frame of n tags takes n + 1 steps. The tag entry
  // names instance 15, which the reduced build keeps as instance 7.
  task load_tag_program(bit [15:0] base_addr);
    reg_write(base_addr + 16'h00, 32'h8100_0000);
    reg_write(base_addr + 16'h04, 32'h8000_0001);
    reg_write(base_addr + 16'h08, 32'hFFFF_0000);
    reg_write(base_addr + 16'h0C, 32'h0000_00FF);
    reg_write(base_addr + 16'h10, 32'h0F00_0C01);
    reg_write(base_addr + 16'h14, 32'h0000_0004);
    reg_write(base_addr + PG_STRIDE + 16'h04, 32'h8000_0001);
    reg_write(base_addr + PG_STRIDE + 16'h0C, 32'h0000_00FF);
    reg_write(base_addr + PG_STRIDE + 16'h14, 32'h0000_000E);
    reg_write(base_addr + PG_INIT, 32'h0000_0C01);
    reg_write(REG_BANK_SWITCH, 32'h1);
    poll_status(REG_STATUS, STATUS_SWITCH_PENDING, "STATUS.switch_pending");
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  // Every header class and hop word count that the reduced parse program
  // handles, then the parse bank map and the step limit. The test checks
  // its own class and word tallies because a netlist run keeps no coverage.
  task test_smoke_reduced();
    string     class_name[7] = '{"other", "IPv4", "IPv6", "UDP", "TCP", "shim", "telemetry"};
    int        limit_first;
    bit [31:0] status;
    bit [15:0] inactive;

    standard_setup("smoke_reduced");
    limit_first = int'(tb_meta(-1, "limit_first", longint'(frame_count)));
    send_frames(0, limit_first);
    wait_quiet();

    reg_read(REG_STATUS, status);
    inactive = REG_BANK_BASE + (status[STATUS_ACTIVE_BANK] ? 16'h0000 : 16'h1000);
    check_bank_map(inactive);
    load_tag_program(inactive);
    send_frames(limit_first, frame_count - limit_first);
    finish();

    foreach (class_name[c]) begin
      if (env.cover_points.classes_parsed[c] == 0) begin
        tb_error($sformatf("no header of class %s was parsed", class_name[c]));
      end
    end
    for (int words = 0; words <= 12; words++) begin
      if (env.cover_points.words_inserted[words] == 0) begin
        tb_error($sformatf("no insertion of %0d words", words));
      end
    end
  endtask
