  // TRACKER UNDER PROOF
  // The harness drives dut_rst_n, inv_valid and inv and the free inputs named
  // below, and watches the nets declared here.
  bank_req_t    [NUM_BANKS-1:0] miss;
  logic         [NUM_BANKS-1:0] miss_ready;
  logic                         walk_req_valid;
  walk_req_t                    walk_req;
  walk_done_t                   walk_done;
  logic                         walk_ans_valid;
  walk_ans_t                    walk_ans;
  logic         [NUM_BANKS-1:0] report_valid;
  fill_report_t [NUM_BANKS-1:0] report;
  logic                         dut_rst_n;

  hs_miss_tracker #(
      .NUM_BANKS    (NUM_BANKS),
      .ENTRIES      (ENTRIES),
      .PENDING_DEPTH(PENDING_DEPTH)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (dut_rst_n),
      .i_miss_valid       (i_miss_valid),
      .o_miss_ready       (miss_ready),
      .i_miss             (miss),
      .o_walk_req_valid   (walk_req_valid),
      .i_walk_req_ready   (i_walk_req_ready),
      .o_walk_req         (walk_req),
      .i_walk_done_valid  (i_walk_done_valid),
      .i_walk_done        (walk_done),
      .o_walk_ans_valid   (walk_ans_valid),
      .i_walk_ans_ready   (i_walk_ans_ready),
      .o_walk_ans         (walk_ans),
      .i_fill_report_valid(report_valid),
      .i_fill_report      (report),
      .i_inv_valid        (inv_valid),
      .i_inv              (inv)
  );
