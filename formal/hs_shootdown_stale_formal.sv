// Epoch order of the shootdown engine's broadcasts, proved on the engine alone.
module hs_shootdown_stale_formal
  import hs_pkg::fence_t, hs_pkg::inv_t, hs_pkg::xc_req_t, hs_pkg::xc_ack_t, hs_pkg::EPOCH_W;
#(
    parameter  int unsigned NUM_CORES = 2,
    parameter  int unsigned NUM_BANKS = 2,
    localparam int unsigned NUM_PORTS = 2 * NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    `include "hs_shootdown_inputs.svh"
);

  `include "hs_shootdown_dut.svh"

  // RESET
  // Reset is asserted in the first cycle and may return at any time. Every
  // other input is free.
  logic start_r = 1'b1;

  always @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // LAST EPOCH
  logic [EPOCH_W-1:0] last_epoch_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) last_epoch_r <= '0;
    else if (inv_valid) last_epoch_r <= inv.epoch;
  end

  // PROPERTY
  // Every broadcast carries the epoch of the one before it plus one, and the
  // first one after reset carries 1.
  always @(posedge i_clk) begin
    if (i_rst_n && inv_valid) a_epoch_step : assert (inv.epoch == last_epoch_r + 1'b1);
  end

`ifndef SYNTHESIS
  p_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_valid |-> inv.epoch == last_epoch_r + 1'b1);
`endif

endmodule
