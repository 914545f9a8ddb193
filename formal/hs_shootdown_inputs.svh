// Free inputs that drive the shootdown engine under test, in each of its harnesses' port lists.
input logic   [NUM_CORES-1:0] i_fence_valid,
input fence_t [NUM_CORES-1:0] i_fence,
input logic                   i_xc_enable,
input logic                   i_xc_ack_valid,
input xc_ack_t                i_xc_ack,
input logic                   i_xc_req_valid,
input xc_req_t                i_xc_req,
input logic   [NUM_PORTS-1:0] i_l1_inv_ack,
input logic   [NUM_BANKS-1:0] i_bank_inv_ack,
input logic                   i_walker_inv_ack
