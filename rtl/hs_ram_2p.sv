// One-read one-write RAM wrapper: behavioural array in simulation, fakeregfile macros or flops in synthesis.
module hs_ram_2p #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,  // read data one cycle after a read, held otherwise
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int unsigned MACRO_DEPTH = 32;
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT);

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_WIDTH = 46;
    localparam int unsigned MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

    logic [MACROS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACROS*MACRO_WIDTH-1:0] rdata_wide;
    logic [MACROS*MACRO_WIDTH-1:0] rdata_held_r;
    logic                          read_r;

    assign wdata_wide = {{(MACROS * MACRO_WIDTH - WIDTH) {1'b0}}, i_wdata};

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (wdata_wide[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rdata_out(rdata_wide[slice*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    // The macro drives its output only after a read, so the last read is held here.
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (read_r) begin
        rdata_held_r <= rdata_wide;
      end
    end

    assign o_rdata = read_r ? rdata_wide[WIDTH-1:0] : rdata_held_r[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (!USE_MACRO || (DEPTH == MACRO_DEPTH))
    else $fatal(1, "hs_ram_2p: no macro of depth %0d", DEPTH);
  end

  // The macro leaves a read of the word being written undefined, so users must avoid it.
  a_no_read_write_collision :
  assert property (@(posedge i_clk) !(i_re && i_we && (i_raddr == i_waddr)));
  a_read_in_range :
  assert property (@(posedge i_clk) !i_re || (32'(i_raddr) < DEPTH));
  a_write_in_range :
  assert property (@(posedge i_clk) !i_we || (32'(i_waddr) < DEPTH));
`endif

endmodule
