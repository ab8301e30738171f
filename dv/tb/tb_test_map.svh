// ============================================================================
// tb_test_map.svh : register map of the configured stages
// ============================================================================
// Included in the body of class tb_test.

  // ==========================================================================
  // Stage registers present and absent
  // ==========================================================================
  // The map has room for six stages. The page, counters and ECC logs of a
  // stage that the build lacks are outside the map, so every access to them
  // gets SLVERR and changes nothing in the present stages.
  localparam int MAP_STAGES = 6;
  localparam int MAP_RAMS_PER_STAGE = 5;
  localparam bit [15:0] MAP_STAGE_STRIDE = 16'h0100;

  int map_accesses[2];
  int map_refused[2];

  // Writes and reads of one address, counted by whether its stage exists
  task map_touch(bit [15:0] addr, bit present, bit write_first);
    tb_axil_req req;
    if (write_first) begin
      req = env.axil.write(addr, $urandom());
      wait_req(req);
      map_count(req, present);
    end
    req = env.axil.read(addr);
    wait_req(req);
    map_count(req, present);
  endtask

  function void map_count(tb_axil_req req, bit present);
    map_accesses[present]++;
    if (req.resp == RESP_SLVERR) map_refused[present]++;
    if (!present && req.model_resp != RESP_SLVERR) begin
      tb_error($sformatf("model accepted 0x%04h of an absent stage", req.addr));
    end
  endfunction

  task map_stage_page(int stage, bit write_first);
    bit [15:0] offsets[$];
    bit [15:0] base_addr = REG_STAGE_BASE + 16'(stage) * MAP_STAGE_STRIDE;
    offsets = '{
        16'h00,
        16'h04,
        16'h08,
        16'h14,
        16'h18,
        16'h1C,
        16'h28,
        16'h2C,
        16'h30,
        16'h34,
        16'h40,
        16'h44,
        16'h80,
        16'h84,
        16'hB8,
        16'hBC,
        16'hC0,
        16'hFC
    };
    foreach (offsets[i]) begin
      map_touch(base_addr + offsets[i], stage < mi_pkg::NUM_STAGES, write_first);
    end
  endtask

  task test_stage_map();
    bit [31:0] value;
    env.open_captures(base);
    wait_reset_done();
    wait_sweep();

    // Pages: present stages written first, so that an absent page that
    // aliased one would change it
    for (int stage = 0; stage < MAP_STAGES; stage++) map_stage_page(stage, 1'b1);
    for (int stage = 0; stage < MAP_STAGES; stage++) map_stage_page(stage, 1'b0);

    // ECC logs of every RAM number, the flow records last
    for (int ram = 0; ram < MAP_STAGES * MAP_RAMS_PER_STAGE + 1; ram++) begin
      bit present = ram < mi_pkg::NUM_STAGES * MAP_RAMS_PER_STAGE ||
          ram == MAP_STAGES * MAP_RAMS_PER_STAGE;
      for (int offset = 0; offset < 16; offset += 4) begin
        map_touch(REG_ECC_LOG + 16'(16 * ram + offset), present, 1'b1);
      end
    end
    reg_read(REG_ECC_UNCORR, value);
    reg_write(REG_ECC_UNCORR, 32'hFFFF_FFFF);
    reg_read(REG_ECC_UNCORR, value);

    // Hit and miss counters of every stage
    for (int stage = 0; stage < MAP_STAGES; stage++) begin
      for (int offset = 0; offset < 16; offset += 4) begin
        map_touch(REG_STAGE_COUNTERS + 16'(16 * stage + offset), stage < mi_pkg::NUM_STAGES, 1'b1);
      end
    end

    // Present pages once more after every absent access
    for (int stage = 0; stage < mi_pkg::NUM_STAGES; stage++) map_stage_page(stage, 1'b0);

    $display("MEASURE stage_map stages=%0d present=%0d/%0d refused absent=%0d/%0d refused",
             mi_pkg::NUM_STAGES, map_refused[1], map_accesses[1], map_refused[0],
             map_accesses[0]);
    if (mi_pkg::NUM_STAGES < MAP_STAGES && map_accesses[0] == 0) begin
      tb_error("no access reached an absent stage");
    end
    finish();
  endtask
