// ============================================================================
// tb_test_index.svh : exact-match commands with refused indexes
// ============================================================================
// Included in the body of class tb_test.

  localparam int IDX_EM_TABLE = 0;
  localparam int IDX_EM_WORDS = 9;
  localparam int IDX_ROW_FIELD = 512;
  localparam int IDX_PADS[5] = '{1, 2, 4, 8, 15};

  function bit [16:0] em_index(int bank, int row, int pad, int way);
    return 17'((bank << 16) | (row << 7) | (pad << 3) | way);
  endfunction

  // One command, its status and, after a read, the read data, all checked
  // against the model
  task index_command(int stage, bit [16:0] index, bit write);
    bit [31:0] value;
    for (int k = 0; k < IDX_EM_WORDS; k++) begin
      reg_write(REG_TBL_WDATA + 16'(4 * k), $urandom());
    end
    reg_write(REG_TBL_INDEX, 32'(index));
    reg_write(REG_TBL_CMD, 32'((stage << 8) | (IDX_EM_TABLE << 4) | int'(write)));
    poll_status(REG_TBL_STATUS, TBL_STATUS_BUSY, "TBL_STATUS.busy");
    reg_read(REG_TBL_STATUS, value);
    for (int k = 0; k < IDX_EM_WORDS; k++) begin
      reg_read(REG_TBL_RDATA + 16'(4 * k), value);
    end
  endtask

  // ==========================================================================
  // Refused exact-match indexes
  // ==========================================================================
  // Valid ways are written first at the places that a refused index would
  // reach if it were taken modulo a field: the same row and way without the
  // index bits 6:3, the next row for ways 5 to 7, and for rows past EM_ROWS
  // the row of the other bank and of bank 0 that the array would run into.
  // Every refused command is then sent as a write and as a read, and every
  // valid way is read back.
  task test_tbl_index();
    bit [16:0] kept   [$];
    bit [16:0] refused[$];
    int        row;
    int        refused_count = 0;
    env.open_captures(base);
    wait_reset_done();
    wait_sweep();

    row = mi_pkg::EM_ROWS / 2;
    for (int way = 0; way < mi_pkg::EM_WAYS; way++) begin
      kept.push_back(em_index(0, row, 0, way));
      kept.push_back(em_index(0, row + 1, 0, way));
      kept.push_back(em_index(1, 3, 0, way));
      kept.push_back(em_index(0, 3, 0, way));
      kept.push_back(em_index(1, mi_pkg::EM_ROWS - 1, 0, way));
    end
    foreach (IDX_PADS[i]) begin
      refused.push_back(em_index(0, row, IDX_PADS[i], $urandom_range(mi_pkg::EM_WAYS - 1)));
      refused.push_back(em_index(1, 3, IDX_PADS[i], 0));
    end
    for (int way = mi_pkg::EM_WAYS; way < 8; way++) begin
      refused.push_back(em_index(0, row, 0, way));
      refused.push_back(em_index(1, mi_pkg::EM_ROWS - 1, 0, way));
    end
    if (mi_pkg::EM_ROWS < IDX_ROW_FIELD) begin
      for (int way = 0; way < mi_pkg::EM_WAYS; way++) begin
        refused.push_back(em_index(0, mi_pkg::EM_ROWS + 3, 0, way));
        refused.push_back(em_index(1, mi_pkg::EM_ROWS + 3, 0, way));
      end
      refused.push_back(em_index(0, mi_pkg::EM_ROWS, 0, 0));
      refused.push_back(em_index(1, IDX_ROW_FIELD - 1, 0, 4));
    end

    for (int stage = 0; stage < mi_pkg::NUM_STAGES; stage++) begin
      foreach (kept[i]) index_command(stage, kept[i], 1'b1);
      foreach (refused[i]) begin
        index_command(stage, refused[i], 1'b1);
        index_command(stage, refused[i], 1'b0);
        refused_count += 2;
      end
      foreach (kept[i]) index_command(stage, kept[i], 1'b0);
    end

    $display("MEASURE tbl_index stages=%0d kept=%0d refused=%0d", mi_pkg::NUM_STAGES,
             kept.size(), refused_count);
    finish();
  endtask
