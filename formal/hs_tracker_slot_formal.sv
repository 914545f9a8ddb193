// Formal harness of the miss tracker's intake, around the tracker harness and its environment.
module hs_tracker_slot_formal
  import hs_pkg::TRACKER_W;
#(
    parameter  int unsigned NUM_BANKS     = 2,
    parameter  int unsigned ENTRIES       = 2,
    parameter  int unsigned PENDING_DEPTH = 2,
    parameter  int unsigned NUM_PORTS     = 4,
    parameter  int unsigned NUM_MSHRS     = 2,
    parameter  int unsigned TAKE_WAIT     = 1,  // cycles a bank's miss may wait for the intake
    localparam int unsigned BANK_W        = $clog2(NUM_BANKS),
    localparam int unsigned PORT_SEL_W    = $clog2(NUM_PORTS),
    localparam int unsigned MSHR_SEL_W    = $clog2(NUM_MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic [NUM_BANKS-1:0]                 i_miss_valid,
    input logic [NUM_BANKS-1:0][PORT_SEL_W-1:0] i_miss_port,
    input logic [NUM_BANKS-1:0][MSHR_SEL_W-1:0] i_miss_mshr,
    input logic [NUM_BANKS-1:0]                 i_miss_page,
    input logic                                 i_walk_req_ready,
    input logic                                 i_walk_done_valid,
    input logic [TRACKER_W-1:0]                 i_walk_done_entry,
    input logic                                 i_walk_ans_ready,
    input logic                                 i_report_dropped,
    input logic                                 i_inv_valid,
    input hs_pkg::inv_t                         i_inv
);

  // TRACKER AND ITS ENVIRONMENT
  // The tracker harness keeps the banks within the tracker's capacity, which
  // covers every L1 MSHR, and its place invariants are proved by its own
  // safety task.
  hs_miss_tracker_formal #(
      .NUM_BANKS    (NUM_BANKS),
      .ENTRIES      (ENTRIES),
      .PENDING_DEPTH(PENDING_DEPTH),
      .NUM_PORTS    (NUM_PORTS),
      .NUM_MSHRS    (NUM_MSHRS),
      .PLACE_CHECKS (1'b1)
  ) u_env (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_miss_valid     (i_miss_valid),
      .i_miss_port      (i_miss_port),
      .i_miss_mshr      (i_miss_mshr),
      .i_miss_page      (i_miss_page),
      .i_walk_req_ready (i_walk_req_ready),
      .i_walk_done_valid(i_walk_done_valid),
      .i_walk_done_entry(i_walk_done_entry),
      .i_walk_ans_ready (i_walk_ans_ready),
      .i_report_dropped (i_report_dropped),
      .i_inv_valid      (i_inv_valid),
      .i_inv            (i_inv)
  );

  // WAIT OF EACH BANK'S MISS
  localparam int unsigned WAIT_W = $clog2(TAKE_WAIT + 2);

  logic [NUM_BANKS-1:0]             miss_ready;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] miss_wait_r;  // cycles the bank's miss has waited

  assign miss_ready = u_env.u_dut.o_miss_ready;

  always @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n || !i_miss_valid[bank] || miss_ready[bank]) miss_wait_r[bank] <= '0;
      else if (miss_wait_r[bank] != '1) miss_wait_r[bank] <= miss_wait_r[bank] + 1'b1;
    end
  end

  // PROPERTIES
  // A bank's miss is taken by its cycle TAKE_WAIT + 1 at the intake, so the
  // bank's miss path reopens its slot in time.
  logic taken_in_time;

  always_comb begin
    taken_in_time = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (32'(miss_wait_r[bank]) > TAKE_WAIT) taken_in_time = 1'b0;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) a_take_wait : assert (taken_in_time);
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      c_miss_waited : cover (32'(miss_wait_r[0]) == TAKE_WAIT);
      c_both_offer : cover (i_miss_valid == '1 && miss_wait_r[1] != '0);
    end
  end

endmodule
