// Response network: carries bank answers to the L1 fill inputs in one register stage.
module hs_resp_net
  import hs_pkg::MAX_PORTS, hs_pkg::bank_rsp_t, hs_pkg::l1_fill_t;
#(
  parameter int unsigned NUM_PORTS = hs_pkg::NUM_PORTS,
  parameter int unsigned NUM_BANKS = hs_pkg::NUM_BANKS
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,
  input  logic      [NUM_BANKS-1:0] i_rsp_valid,
  input  bank_rsp_t [NUM_BANKS-1:0] i_rsp,
  output logic      [NUM_PORTS-1:0] o_fill_valid,
  output l1_fill_t  [NUM_PORTS-1:0] o_fill
);

  logic     [NUM_PORTS-1:0][NUM_BANKS-1:0] wanted;
  logic     [NUM_PORTS-1:0]                fill_valid_r;
  logic     [NUM_PORTS-1:0]                fill_valid_nxt;
  l1_fill_t [NUM_PORTS-1:0]                fill_r;
  l1_fill_t [NUM_PORTS-1:0]                fill_nxt;

  // SELECT
  // The scheduler places answers so that at most one bank answers an L1 in a
  // cycle. The lowest bank is taken should that ever fail.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      fill_valid_nxt[port] = 1'b0;
      fill_nxt[port]       = '0;
      for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
        wanted[port][bank] = i_rsp_valid[bank] && i_rsp[bank].waiters.valid[port];
        if (wanted[port][bank]) begin
          fill_valid_nxt[port]     = 1'b1;
          fill_nxt[port].mshr      = i_rsp[bank].waiters.mshr[port];
          fill_nxt[port].epoch     = i_rsp[bank].epoch;
          fill_nxt[port].from_walk = i_rsp[bank].from_walk;
          fill_nxt[port].result    = i_rsp[bank].result;
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= '0;
    end else begin
      fill_valid_r <= fill_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (fill_valid_nxt[port]) begin
        fill_r[port] <= fill_nxt[port];
      end
    end
  end

  assign o_fill_valid = i_rst_n ? fill_valid_r : '0;
  assign o_fill       = fill_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_PORTS <= MAX_PORTS)
    else $fatal(1, "hs_resp_net: waiters are sized for MAX_PORTS");
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_one_answer_per_l1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wanted[port]))
    else $error("hs_resp_net: two bank answers for port %0d in one cycle", port);
  end
`endif

endmodule
