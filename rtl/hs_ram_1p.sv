// Single-port RAM wrapper: behavioural array in simulation, fakeram macros or flops in synthesis.
module hs_ram_1p #(
  parameter int unsigned DEPTH  = 128,
  parameter int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,     // read or write this cycle
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata   // read data one cycle after a read, held otherwise
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned FLOP_LIMIT  = 4096;
  localparam bit          USE_MACRO   = (DEPTH * WIDTH > FLOP_LIMIT);

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACROS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    logic [MACROS*MACRO_WIDTH-1:0] wdata_wide;
    logic [MACROS*MACRO_WIDTH-1:0] rdata_wide;
    logic [MACROS*MACRO_WIDTH-1:0] rdata_held_r;
    logic                          read_r;

    assign wdata_wide = {{(MACROS * MACRO_WIDTH - WIDTH){1'b0}}, i_wdata};

    for (genvar slice = 0; slice < MACROS; slice++) begin : g_slice
      fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata_wide[slice*MACRO_WIDTH+:MACRO_WIDTH]),
        .rd_out (rdata_wide[slice*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    // The macro drives its output only after a read, so the last read is held here.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (read_r) begin
        rdata_held_r <= rdata_wide;
      end
    end

    assign o_rdata = read_r ? rdata_wide[WIDTH-1:0] : rdata_held_r[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
      end
    end
  end
`else
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (!USE_MACRO || (DEPTH == MACRO_DEPTH))
    else $fatal(1, "hs_ram_1p: no macro of depth %0d", DEPTH);
  end
`endif

endmodule
