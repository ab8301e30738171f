// ============================================================================
// tb_axil.svh : AXI4-Lite master with random handshake delays
// ============================================================================

class tb_axil_req;
  bit            write;
  bit     [15:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb;
  bit            check;
  bit     [31:0] mask;
  bit            aw_done;
  bit            w_done;
  bit            done;
  bit            lost;
  bit     [ 1:0] resp;
  bit     [31:0] rdata;
  bit     [ 1:0] model_resp;
  bit     [31:0] model_data;
  longint        issue_cycle;
  longint        done_cycle;
  bit     [31:0] tbl_index;
  bit     [31:0] tbl_wdata    [17];
  longint        finish_cycle;
  longint        perform_cycle;
  longint        aw_cycle;
  longint        w_cycle;
  longint        offer_cycle;
endclass

class tb_axil;

  // Requests not yet started, started, and on each channel
  tb_axil_req        write_queue    [ $];
  tb_axil_req        read_queue     [ $];
  tb_axil_req        write_flight   [ $];
  tb_axil_req        read_flight    [ $];
  tb_axil_req        aw_queue       [ $];
  tb_axil_req        w_queue        [ $];
  tb_axil_req        aw_current;
  tb_axil_req        w_current;
  tb_axil_req        ar_current;
  int                aw_wait;
  int                w_wait;
  int                ar_wait;

  // Shaping
  int                delay_max;
  int                ready_pct;
  int                outstanding;
  bit                start_into_reset;

  // Bus values for the next cycle
  bit                awvalid;
  bit         [15:0] awaddr;
  bit                wvalid;
  bit         [31:0] wdata;
  bit         [ 3:0] wstrb;
  bit                bready;
  bit                arvalid;
  bit         [15:0] araddr;
  bit                rready;

  // Previous cycle, for the response channel rules
  bit                prev_rst_n;
  bit                prev_bvalid;
  bit                prev_bready;
  bit         [ 1:0] prev_bresp;
  bit                prev_rvalid;
  bit                prev_rready;
  bit         [31:0] prev_rdata;
  bit         [ 1:0] prev_rresp;

  // Completed writes, for the register mirrors of the environment
  tb_axil_req        completed      [ $];
  longint            last_progress;

  // Table commands and bank switches held back from the model, with the
  // indirect registers they were written with
  bit                defer_commands;
  tb_axil_req        deferred       [ $];
  bit         [31:0] tbl_index;
  bit         [31:0] tbl_wdata      [17];

  function new();
    ready_pct   = 100;
    outstanding = 1;
    bready      = 1'b1;
    rready      = 1'b1;
  endfunction

  function tb_axil_req write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                             bit check = 1'b1);
    tb_axil_req req = new();
    req.write = 1'b1;
    req.addr  = addr;
    req.data  = data;
    req.strb  = strb;
    req.check = check;
    req.mask  = '1;
    write_queue.push_back(req);
    return req;
  endfunction

  function tb_axil_req read(bit [15:0] addr, bit check = 1'b1, bit [31:0] mask = '1);
    tb_axil_req req = new();
    req.write = 1'b0;
    req.addr  = addr;
    req.check = check;
    req.mask  = mask;
    read_queue.push_back(req);
    return req;
  endfunction

  function bit idle();
    return write_queue.size() == 0 && read_queue.size() == 0 && write_flight.size() == 0 &&
        read_flight.size() == 0;
  endfunction

  function int draw_delay();
    return (delay_max > 0) ? $urandom_range(delay_max, 0) : 0;
  endfunction

  // --------------------------------------------------------------------------
  // One clock edge
  // --------------------------------------------------------------------------
  function void step(longint c, bit rst_n, bit rst_next, bit awready, bit wready, bit bvalid,
                     bit [1:0] bresp, bit arready, bit rvalid, bit [31:0] rdata, bit [1:0] rresp);
    // Handshakes
    if (rst_n) begin
      if (bvalid && write_flight.size() > 0 && write_flight[0].offer_cycle == 0) begin
        write_flight[0].offer_cycle = c;
      end
      if (rvalid && read_flight.size() > 0 && read_flight[0].offer_cycle == 0) begin
        read_flight[0].offer_cycle = c;
      end
      if (awvalid && awready) begin
        aw_current.aw_done = 1'b1;
        aw_current.aw_cycle = c;
        if (aw_current.w_done) aw_current.perform_cycle = c;
        aw_current         = null;
        awvalid            = 1'b0;
        last_progress      = c;
      end
      if (wvalid && wready) begin
        w_current.w_done = 1'b1;
        w_current.w_cycle = c;
        if (w_current.aw_done) w_current.perform_cycle = c;
        w_current        = null;
        wvalid           = 1'b0;
        last_progress    = c;
      end
      if (arvalid && arready) begin
        ar_current.aw_done       = 1'b1;
        ar_current.perform_cycle = c;
        ar_current               = null;
        arvalid            = 1'b0;
        last_progress      = c;
      end
      if (bvalid && bready) begin
        take_write_response(c, bresp);
      end
      if (rvalid && rready) begin
        take_read_response(c, rdata, rresp);
      end
      check_channels(bvalid, bresp, rvalid, rdata, rresp);
    end

    // Transactions in flight get no response across a reset
    if (!rst_n) begin
      foreach (write_flight[i]) begin
        write_flight[i].lost = 1'b1;
        write_flight[i].done = 1'b1;
      end
      foreach (read_flight[i]) begin
        read_flight[i].lost = 1'b1;
        read_flight[i].done = 1'b1;
      end
      write_flight.delete();
      read_flight.delete();
      aw_queue.delete();
      w_queue.delete();
      aw_current = null;
      w_current  = null;
      ar_current = null;
      awvalid    = 1'b0;
      wvalid     = 1'b0;
      arvalid    = 1'b0;
    end

    prev_rst_n  = rst_n;
    prev_bvalid = bvalid;
    prev_bready = bready;
    prev_bresp  = bresp;
    prev_rvalid = rvalid;
    prev_rready = rready;
    prev_rdata  = rdata;
    prev_rresp  = rresp;

    // A master sharing the reset can still raise a valid in the first reset
    // cycle, which it decides before it sees the reset
    if (rst_next || (start_into_reset && rst_n)) begin
      start_requests(c);
    end
    bready = (ready_pct >= 100) || ($urandom_range(99) < ready_pct);
    rready = (ready_pct >= 100) || ($urandom_range(99) < ready_pct);
  endfunction

  function void start_requests(longint c);
    while (write_queue.size() > 0 && write_flight.size() < outstanding) begin
      tb_axil_req req = write_queue.pop_front();
      req.issue_cycle = c + 1;
      write_flight.push_back(req);
      aw_queue.push_back(req);
      w_queue.push_back(req);
    end
    if (aw_current == null && aw_queue.size() > 0) begin
      aw_current = aw_queue.pop_front();
      aw_wait    = draw_delay();
    end
    if (w_current == null && w_queue.size() > 0) begin
      w_current = w_queue.pop_front();
      w_wait    = draw_delay();
    end
    if (aw_current != null && !awvalid) begin
      if (aw_wait == 0) begin
        awvalid = 1'b1;
        awaddr  = aw_current.addr;
      end else begin
        aw_wait--;
      end
    end
    if (w_current != null && !wvalid) begin
      if (w_wait == 0) begin
        wvalid = 1'b1;
        wdata  = w_current.data;
        wstrb  = w_current.strb;
      end else begin
        w_wait--;
      end
    end

    if (ar_current == null && read_queue.size() > 0 && read_flight.size() < outstanding) begin
      ar_current             = read_queue.pop_front();
      ar_current.issue_cycle = c + 1;
      ar_wait                = draw_delay();
      read_flight.push_back(ar_current);
    end
    if (ar_current != null && !arvalid) begin
      if (ar_wait == 0) begin
        arvalid = 1'b1;
        araddr  = ar_current.addr;
      end else begin
        ar_wait--;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Responses, compared with the model
  // --------------------------------------------------------------------------
  function void take_write_response(longint c, bit [1:0] bresp);
    tb_axil_req req;
    last_progress = c;
    if (write_flight.size() == 0 || !write_flight[0].aw_done || !write_flight[0].w_done) begin
      tb_error("axil: write response without a completed address and data");
      return;
    end
    req            = write_flight.pop_front();
    req.resp       = bresp;
    req.done       = 1'b1;
    req.done_cycle = c;
    if (req.addr == REG_TBL_INDEX) begin
      tbl_index = req.data;
    end
    if (req.addr >= REG_TBL_WDATA && req.addr < REG_TBL_WDATA + 16'd68) begin
      tbl_wdata[(req.addr-REG_TBL_WDATA)/4] = req.data;
    end
    if (defer_commands && (req.addr == REG_TBL_CMD || req.addr == REG_BANK_SWITCH)) begin
      req.model_resp = RESP_OKAY;
      req.tbl_index  = tbl_index;
      req.tbl_wdata  = tbl_wdata;
      if (bresp == RESP_OKAY) begin
        deferred.push_back(req);
      end
    end else begin
      req.model_resp = 2'(mi_dpi_reg_write(32'(req.addr), req.data, 32'(req.strb)));
    end
    if (req.check && req.resp != req.model_resp) begin
      tb_error($sformatf(
               "axil: write 0x%04h = 0x%08h strb %h: resp %0d, model %0d",
               req.addr,
               req.data,
               req.strb,
               req.resp,
               req.model_resp
               ));
    end
    completed.push_back(req);
  endfunction

  function void take_read_response(longint c, bit [31:0] rdata, bit [1:0] rresp);
    tb_axil_req  req;
    int unsigned model_data;
    last_progress = c;
    if (read_flight.size() == 0 || !read_flight[0].aw_done) begin
      tb_error("axil: read response without a completed address");
      return;
    end
    req            = read_flight.pop_front();
    req.resp       = rresp;
    req.rdata      = rdata;
    req.done       = 1'b1;
    req.done_cycle = c;
    req.model_resp = 2'(mi_dpi_reg_read(32'(req.addr), model_data));
    req.model_data = model_data;
    if (rresp == RESP_SLVERR && rdata != 0) begin
      tb_error($sformatf("axil: read 0x%04h refused with data 0x%08h", req.addr, rdata));
    end
    if (req.check && (req.resp != req.model_resp ||
                      (req.rdata & req.mask) != (req.model_data & req.mask))) begin
      tb_error($sformatf(
               "axil: read 0x%04h = 0x%08h resp %0d, model 0x%08h resp %0d (mask %h)",
               req.addr,
               req.rdata,
               req.resp,
               req.model_data,
               req.model_resp,
               req.mask
               ));
    end
  endfunction

  function void check_channels(bit bvalid, bit [1:0] bresp, bit rvalid, bit [31:0] rdata,
                               bit [1:0] rresp);
    if (!prev_rst_n) begin
      return;
    end
    if (prev_bvalid && !prev_bready && (!bvalid || bresp != prev_bresp)) begin
      tb_error("axil: write response changed before it was accepted");
    end
    if (prev_rvalid && !prev_rready && (!rvalid || rdata != prev_rdata || rresp != prev_rresp))
    begin
      tb_error("axil: read response changed before it was accepted");
    end
  endfunction

endclass
