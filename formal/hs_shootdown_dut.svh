// Shootdown engine under test, included by each of its harnesses.
logic [NUM_CORES-1:0] fence_done;
logic                 xc_req_valid;
xc_req_t              xc_req;
logic                 xc_ack_valid;
xc_ack_t              xc_ack;
logic                 inv_valid;
inv_t                 inv;

hs_shootdown #(
    .NUM_CORES(NUM_CORES),
    .NUM_BANKS(NUM_BANKS)
) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_fence_valid   (i_fence_valid),
    .i_fence         (i_fence),
    .o_fence_done    (fence_done),
    .i_xc_enable     (i_xc_enable),
    .o_xc_req_valid  (xc_req_valid),
    .o_xc_req        (xc_req),
    .i_xc_ack_valid  (i_xc_ack_valid),
    .i_xc_ack        (i_xc_ack),
    .i_xc_req_valid  (i_xc_req_valid),
    .i_xc_req        (i_xc_req),
    .o_xc_ack_valid  (xc_ack_valid),
    .o_xc_ack        (xc_ack),
    .o_inv_valid     (inv_valid),
    .o_inv           (inv),
    .i_l1_inv_ack    (i_l1_inv_ack),
    .i_bank_inv_ack  (i_bank_inv_ack),
    .i_walker_inv_ack(i_walker_inv_ack)
);
