// =============================================================================
// mi_csr_axil.sv : AXI4-Lite slave to register bus
// =============================================================================

module mi_csr_axil
  import mi_pkg::*;
  import mi_csr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic    [ RB_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic    [AXI_DATA_W-1:0] i_axil_wdata,
    input  logic    [AXI_STRB_W-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic    [AXI_RESP_W-1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic    [ RB_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic    [AXI_DATA_W-1:0] o_axil_rdata,
    output logic    [AXI_RESP_W-1:0] o_axil_rresp,
    output rb_req_t                  o_rb_req,
    input  rb_rsp_t                  i_rb_rsp
);

  // ===========================================================================
  // Held requests
  // ===========================================================================
  logic                           aw_held_r;
  logic    [RB_ADDR_W-1:WORD_LSB] aw_addr_r;
  logic                           aw_aligned_r;
  logic                           w_held_r;
  logic    [      AXI_DATA_W-1:0] w_data_r;
  logic                           w_full_r;
  logic                           ar_held_r;
  logic    [RB_ADDR_W-1:WORD_LSB] ar_addr_r;
  logic                           ar_aligned_r;
  logic                           write_issued_r;
  logic                           read_issued_r;

  logic                           awready_r;
  logic                           wready_r;
  logic                           arready_r;
  logic                           bvalid_r;
  logic    [      AXI_RESP_W-1:0] bresp_r;
  logic                           rvalid_r;
  logic    [      AXI_DATA_W-1:0] rdata_r;
  logic    [      AXI_RESP_W-1:0] rresp_r;

  rb_req_t                        rb_req_r;
  access_e [          RB_LAT-1:1] flight_kind_r;
  access_e                        request_kind_r;
  access_e                        response_kind_r;

  logic                           aw_take;
  logic                           w_take;
  logic                           ar_take;
  logic                           b_done;
  logic                           r_done;
  logic                           aw_held_nxt;
  logic                           w_held_nxt;
  logic                           ar_held_nxt;
  logic                           write_waiting;
  logic                           read_waiting;
  logic                           bus_free;
  logic                           issue_write;
  logic                           issue_read;
  logic                           response_ok;

  always_comb begin
    aw_take = i_axil_awvalid && awready_r;
    w_take = i_axil_wvalid && wready_r;
    ar_take = i_axil_arvalid && arready_r;
    b_done = bvalid_r && i_axil_bready;
    r_done = rvalid_r && i_axil_rready;

    aw_held_nxt = (aw_held_r && !b_done) || aw_take;
    w_held_nxt = (w_held_r && !b_done) || w_take;
    ar_held_nxt = (ar_held_r && !r_done) || ar_take;
  end

  // ===========================================================================
  // Register bus issue
  // ===========================================================================
  // The answer comes back RB_LAT cycles after the request, and a request is
  // issued only once the one before it is answered, so at most one is on its
  // way. A write that is ready goes ahead of a read. A partial or unaligned
  // access keeps its turn but is not sent, so no unit answers it and it ends
  // with SLVERR.
  always_comb begin
    write_waiting = aw_held_r && w_held_r && !write_issued_r;
    read_waiting = ar_held_r && !read_issued_r;
    bus_free = (request_kind_r == ACC_NONE);
    for (int k = 1; k < RB_LAT; k++) begin
      bus_free = bus_free && (flight_kind_r[k] == ACC_NONE);
    end
    issue_write = write_waiting && bus_free;
    issue_read  = read_waiting && bus_free && !write_waiting;
    response_ok = i_rb_rsp.ack && !i_rb_rsp.err;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r       <= 1'b0;
      w_held_r        <= 1'b0;
      ar_held_r       <= 1'b0;
      write_issued_r  <= 1'b0;
      read_issued_r   <= 1'b0;
      awready_r       <= 1'b0;
      wready_r        <= 1'b0;
      arready_r       <= 1'b0;
      bvalid_r        <= 1'b0;
      bresp_r         <= RESP_OKAY;
      rvalid_r        <= 1'b0;
      rdata_r         <= '0;
      rresp_r         <= RESP_OKAY;
      rb_req_r        <= '0;
      request_kind_r  <= ACC_NONE;
      response_kind_r <= ACC_NONE;
      for (int k = 1; k < RB_LAT; k++) begin
        flight_kind_r[k] <= ACC_NONE;
      end
    end else begin
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      ar_held_r <= ar_held_nxt;
      awready_r <= !aw_held_nxt;
      wready_r  <= !w_held_nxt;
      arready_r <= !ar_held_nxt;

      // issue
      if (issue_write) begin
        rb_req_r.valid <= w_full_r && aw_aligned_r;
        rb_req_r.write <= 1'b1;
        rb_req_r.addr  <= {aw_addr_r, WORD_LSB'(0)};
        rb_req_r.wdata <= w_data_r;
        request_kind_r <= ACC_WRITE;
      end else if (issue_read) begin
        rb_req_r.valid <= ar_aligned_r;
        rb_req_r.write <= 1'b0;
        rb_req_r.addr  <= {ar_addr_r, WORD_LSB'(0)};
        rb_req_r.wdata <= '0;
        request_kind_r <= ACC_READ;
      end else begin
        rb_req_r       <= '0;
        request_kind_r <= ACC_NONE;
      end
      flight_kind_r[1] <= request_kind_r;
      for (int k = 2; k < RB_LAT; k++) begin
        flight_kind_r[k] <= flight_kind_r[k-1];
      end
      response_kind_r <= flight_kind_r[RB_LAT-1];

      if (issue_write) begin
        write_issued_r <= 1'b1;
      end else if (b_done) begin
        write_issued_r <= 1'b0;
      end
      if (issue_read) begin
        read_issued_r <= 1'b1;
      end else if (r_done) begin
        read_issued_r <= 1'b0;
      end

      // write response
      if (response_kind_r == ACC_WRITE) begin
        bvalid_r <= 1'b1;
        bresp_r  <= response_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (b_done) begin
        bvalid_r <= 1'b0;
      end

      // read response, data zero on any error
      if (response_kind_r == ACC_READ) begin
        rvalid_r <= 1'b1;
        rdata_r  <= response_ok ? i_rb_rsp.rdata : '0;
        rresp_r  <= response_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (r_done) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  // Payload capture
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r    <= i_axil_awaddr[RB_ADDR_W-1:WORD_LSB];
      aw_aligned_r <= i_axil_awaddr[WORD_LSB-1:0] == '0;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_full_r <= &i_axil_wstrb;
    end
    if (ar_take) begin
      ar_addr_r    <= i_axil_araddr[RB_ADDR_W-1:WORD_LSB];
      ar_aligned_r <= i_axil_araddr[WORD_LSB-1:0] == '0;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_axil_awready = awready_r;
  assign o_axil_wready  = wready_r;
  assign o_axil_arready = arready_r;
  assign o_axil_bvalid  = bvalid_r;
  assign o_axil_bresp   = bresp_r;
  assign o_axil_rvalid  = rvalid_r;
  assign o_axil_rdata   = rdata_r;
  assign o_axil_rresp   = rresp_r;
  assign o_rb_req       = rb_req_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Slave side
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("mi_csr_axil: write response changed before bready");

  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid)
  else $error("mi_csr_axil: rvalid dropped before rready");

  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> $stable(
      {o_axil_rdata, o_axil_rresp}
  ))
  else $error("mi_csr_axil: read response changed before rready");

  // Checks the reset itself, so it is the one property not disabled in reset
  a_quiet_after_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |=> !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid
      && !o_axil_rvalid && !o_rb_req.valid)
  else $error("mi_csr_axil: ready, valid or request high after a reset cycle");

  // One write and one read at a time
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid |-> aw_held_r && w_held_r && write_issued_r)
  else $error("mi_csr_axil: write response without a held write");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid |-> ar_held_r && read_issued_r)
  else $error("mi_csr_axil: read response without a held read");

  // One outstanding register-bus request, answered at its fixed latency
  for (genvar k = 1; k <= RB_LAT; k++) begin : g_one_outstanding
    a_one_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_kind_r != ACC_NONE |-> ##k request_kind_r == ACC_NONE)
    else $error("mi_csr_axil: request issued while one is on its way");
  end

  a_request_has_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_req.valid |-> request_kind_r != ACC_NONE)
  else $error("mi_csr_axil: request without a kind");

  a_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rb_rsp.ack |-> $past(
      o_rb_req.valid, RB_LAT
  ) && response_kind_r != ACC_NONE)
  else $error("mi_csr_axil: answer without a request RB_LAT cycles before");
`endif

endmodule
