// Walker pool under test, included by each of its harnesses.
logic       dut_rst_n;
logic       walk_req_valid;
logic       walk_req_ready;
walk_req_t  walk_req;
logic       walk_done_valid;
walk_done_t walk_done;
logic       rd_valid;
logic       rd_ready;
rd_req_t    rd;
logic       beat_valid;
rd_beat_t   beat;
logic       inv_valid;
inv_t       inv;
logic       inv_ack;

hs_walker_pool #(
    .NUM_WALKERS (NUM_WALKERS),
    .PWC_ENTRIES (PWC_ENTRIES),
    .GTLB_ENTRIES(GTLB_ENTRIES)
) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (dut_rst_n),
    .i_walk_req_valid (walk_req_valid),
    .o_walk_req_ready (walk_req_ready),
    .i_walk_req       (walk_req),
    .o_walk_done_valid(walk_done_valid),
    .o_walk_done      (walk_done),
    .o_rd_valid       (rd_valid),
    .i_rd_ready       (rd_ready),
    .o_rd             (rd),
    .i_beat_valid     (beat_valid),
    .i_beat           (beat),
    .i_inv_valid      (inv_valid),
    .i_inv            (inv),
    .o_inv_ack        (inv_ack)
);
