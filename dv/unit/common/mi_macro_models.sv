// =============================================================================
// mi_macro_models.sv : simulation models of the ASAP7 RAM macros
// =============================================================================

// Pin names follow the platform Liberty files. Enables are taken as active
// high and the register-file write mask as one bit per data bit, one meaning
// write. The read port drives a fresh random word after every clock edge that
// is not a read, so a wrapper that relied on the output holding would fail.

// =============================================================================
// One-port core
// =============================================================================
module mi_model_ram_1p #(
    parameter string NAME  = "",
    parameter int    WORDS = 64,
    parameter int    WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];

  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // Imported because Icarus takes no package-qualified call as a statement
  import mi_macro_model_pkg::register_instance;

  initial register_instance(NAME);

  // The enables are sampled half a cycle ahead of the edge that takes them,
  // clear of the zero-delay cell models of a netlist
`ifdef MI_GATE_MI_TOP
  import mi_macro_model_pkg::check_enables;

  always @(negedge clk) check_enables({ce_in, ce_in & we_in});
`endif

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= noise();
    end
  end

endmodule

// =============================================================================
// Register-file core
// =============================================================================
module mi_model_regfile #(
    parameter string NAME  = "",
    parameter int    WORDS = 64,
    parameter int    WIDTH = 32
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[WORDS];

  function automatic logic [WIDTH-1:0] noise();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // Imported because Icarus takes no package-qualified call as a statement
  import mi_macro_model_pkg::register_instance;

  initial register_instance(NAME);

`ifdef MI_GATE_MI_TOP
  import mi_macro_model_pkg::check_enables;

  always @(negedge wclk) check_enables({1'b0, wen_in});
  always @(negedge rclk) check_enables({1'b0, ren_in});
`endif

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= noise();
    end
  end

endmodule

// =============================================================================
// Named macros
// =============================================================================
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  mi_model_ram_1p #(
      .NAME ("fakeram7_256x256"),
      .WORDS(256),
      .WIDTH(256)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  mi_model_ram_1p #(
      .NAME ("fakeram7_64x256"),
      .WORDS(64),
      .WIDTH(256)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  mi_model_ram_1p #(
      .NAME ("fakeram7_2048x39"),
      .WORDS(2048),
      .WIDTH(39)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  mi_model_ram_1p #(
      .NAME ("fakeram7_128x64"),
      .WORDS(128),
      .WIDTH(64)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  mi_model_ram_1p #(
      .NAME ("fakeram7_256x32"),
      .WORDS(256),
      .WIDTH(32)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  mi_model_regfile #(
      .NAME ("fakeregfile_128x64"),
      .WORDS(128),
      .WIDTH(64)
  ) u_core (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  mi_model_regfile #(
      .NAME ("fakeregfile_64x64"),
      .WORDS(64),
      .WIDTH(64)
  ) u_core (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);
  mi_model_regfile #(
      .NAME ("fakeregfile_32x46"),
      .WORDS(32),
      .WIDTH(46)
  ) u_core (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );
endmodule
