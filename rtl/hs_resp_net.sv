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
  logic     [NUM_PORTS-1:0][NUM_BANKS-1:0] pick;
  logic     [NUM_PORTS-1:0]                fill_valid_r;
  logic     [NUM_PORTS-1:0]                fill_valid_nxt;
  l1_fill_t [NUM_PORTS-1:0]                fill_r;
  l1_fill_t [NUM_PORTS-1:0]                fill_nxt;
  l1_fill_t [NUM_BANKS-1:0][NUM_PORTS-1:0] offered;

  // SELECT
  // The scheduler places answers so that at most one bank answers an L1 in a
  // cycle. The lowest bank is taken should that ever fail. The pick is one-hot,
  // so the late valids select the answer word in a single step.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        wanted[port][bank]            = i_rsp_valid[bank] && i_rsp[bank].waiters.valid[port];
        offered[bank][port].mshr      = i_rsp[bank].waiters.mshr[port];
        offered[bank][port].epoch     = i_rsp[bank].epoch;
        offered[bank][port].from_walk = i_rsp[bank].from_walk;
        offered[bank][port].result    = i_rsp[bank].result;
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    hs_first_one #(
      .WIDTH(NUM_BANKS)
    ) u_pick (
      .i_bits (wanted[port]),
      .o_first(pick[port]),
      .o_any  (fill_valid_nxt[port])
    );

    always_comb begin
      fill_nxt[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        fill_nxt[port] = fill_nxt[port] |
          (offered[bank][port] & {$bits(l1_fill_t) {pick[port][bank]}});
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

  // The answer word is taken in every cycle, so that the late valids meet no
  // enable. It is zero in a cycle without an answer for the port.
  always_ff @(posedge i_clk) begin
    fill_r <= fill_nxt;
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
