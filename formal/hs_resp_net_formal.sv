// Formal harness of the response network at four ports and two banks.
module hs_resp_net_formal
  import hs_pkg::bank_rsp_t, hs_pkg::l1_fill_t;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned NUM_BANKS = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [NUM_BANKS-1:0] i_rsp_valid,
    input bank_rsp_t [NUM_BANKS-1:0] i_rsp
);

  logic     [NUM_PORTS-1:0] fill_valid;
  l1_fill_t [NUM_PORTS-1:0] fill;

  hs_resp_net #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rsp_valid (i_rsp_valid),
      .i_rsp       (i_rsp),
      .o_fill_valid(fill_valid),
      .o_fill      (fill)
  );

  // RESET AT THE START
  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // SCHEDULER RULE
  // At most one bank answers any one L1 in a cycle.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] wanted;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        wanted[port][bank] = i_rsp_valid[bank] && i_rsp[bank].waiters.valid[port];
      end
      assume ((wanted[port] & (wanted[port] - 1'b1)) == '0);
    end
  end

  // EXPECTED FILLS
  // The reference picks the answering bank by its own loop, one cycle late.
  logic     [NUM_PORTS-1:0] expect_valid_r;
  l1_fill_t [NUM_PORTS-1:0] expect_r;
  logic                     past_rst_n_r = 1'b0;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_valid_r[port] <= 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (wanted[port][bank]) begin
          expect_valid_r[port]     <= 1'b1;
          expect_r[port].mshr      <= i_rsp[bank].waiters.mshr[port];
          expect_r[port].epoch     <= i_rsp[bank].epoch;
          expect_r[port].from_walk <= i_rsp[bank].from_walk;
          expect_r[port].result    <= i_rsp[bank].result;
        end
      end
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    // an answer sampled in reset is dropped
    if (!i_rst_n || !past_rst_n_r) a_reset_quiet : assert (fill_valid == '0);

    // exactly the waiters of each answer get it, one cycle later
    if (i_rst_n && past_rst_n_r) begin
      a_fill_to_waiters : assert (fill_valid == expect_valid_r);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (expect_valid_r[port]) assert (fill[port] == expect_r[port]);
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) c_two_banks_two_ports : cover (fill_valid[0] && fill_valid[3] && fill[0] != fill[3]);
  end

endmodule
