// Response network under random bank answers and resets.
module tb_resp_net_env
  import hs_pkg::*;
#(
  parameter int unsigned CYCLES = 5000
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_passed,
  output int   o_failed
);

  localparam int unsigned BANKS = hs_pkg::NUM_BANKS;
  localparam int unsigned PORTS = hs_pkg::NUM_PORTS;

  logic                    rst_n;
  logic      [BANKS-1:0]   rsp_valid;
  bank_rsp_t [BANKS-1:0]   rsp;
  logic      [PORTS-1:0]   fill_valid;
  l1_fill_t  [PORTS-1:0]   fill;

  hs_resp_net #(
    .NUM_PORTS(PORTS),
    .NUM_BANKS(BANKS)
  ) u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_rsp_valid (rsp_valid),
    .i_rsp       (rsp),
    .o_fill_valid(fill_valid),
    .o_fill      (fill)
  );

  logic     [PORTS-1:0] expected_valid;
  l1_fill_t [PORTS-1:0] expected_fill;
  int                   cycle;
  int                   passed;
  int                   failed;
  int                   delivered;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("resp_net cycle %0d: %s", cycle, what);
    end
  endfunction

  initial begin
    o_done         = 1'b0;
    rst_n          = 1'b0;
    rsp_valid      = '0;
    rsp            = '0;
    expected_valid = '0;
    expected_fill  = '0;
    passed         = 0;
    failed         = 0;
    delivered      = 0;
    cycle          = 0;
    while (cycle < CYCLES) begin
      int owner [PORTS];
      @(posedge i_clk);
      #1;
      cycle++;
      rst_n = (cycle > 3) && ($urandom_range(499) != 0);
      #1;

      // CHECK
      if (!rst_n) begin
        check(fill_valid == '0, "fill valid in reset");
      end else begin
        check(fill_valid == expected_valid,
              $sformatf("valid %h, expected %h", fill_valid, expected_valid));
        for (int port = 0; port < PORTS; port++) begin
          if (expected_valid[port]) begin
            check(fill[port] == expected_fill[port], $sformatf("port %0d fill", port));
            delivered++;
          end
        end
      end

      // DRIVE
      // Each port is given to at most one bank, as the scheduler places answers.
      for (int port = 0; port < PORTS; port++) begin
        owner[port] = ($urandom_range(2) == 0) ? int'($urandom_range(BANKS - 1)) : -1;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        rsp_valid[bank]     = ($urandom_range(3) != 0);
        rsp[bank].epoch     = EPOCH_W'($urandom());
        rsp[bank].from_walk = $urandom_range(1);
        rsp[bank].result    = '0;
        rsp[bank].result.gpa = GPA_W'({$urandom(), $urandom()});
        rsp[bank].result.xlate.ppn = PPN_W'({$urandom(), $urandom()});
        rsp[bank].result.fault = fault_e'($urandom_range(3));
        for (int port = 0; port < MAX_PORTS; port++) begin
          rsp[bank].waiters.valid[port] = (port < PORTS) && (owner[port] == bank);
          rsp[bank].waiters.mshr[port]  = MSHR_W'($urandom());
        end
      end
      expected_valid = '0;
      for (int port = 0; port < PORTS; port++) begin
        if (rst_n && (owner[port] >= 0) && rsp_valid[owner[port]]) begin
          expected_valid[port]          = 1'b1;
          expected_fill[port].mshr      = rsp[owner[port]].waiters.mshr[port];
          expected_fill[port].epoch     = rsp[owner[port]].epoch;
          expected_fill[port].from_walk = rsp[owner[port]].from_walk;
          expected_fill[port].result    = rsp[owner[port]].result;
        end
      end
    end
    rsp_valid = '0;
    check(delivered > CYCLES, "too few answers delivered");
    o_passed = passed;
    o_failed = failed;
    o_done   = 1'b1;
  end

endmodule
