// Fan-out copy of a register, held in a module of its own so that synthesis keeps it apart from its twin.
(* keep_hierarchy = "yes" *)
module hs_l1_copy #(
    parameter int unsigned             WIDTH       = 1,
    parameter bit                      RESET       = 1'b0,  // clear to RESET_VALUE on i_rst_n low
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_value,
    output logic [WIDTH-1:0] o_value
);

  logic [WIDTH-1:0] value_r;

  if (RESET) begin : g_reset
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        value_r <= RESET_VALUE;
      end else if (i_load) begin
        value_r <= i_value;
      end
    end
  end else begin : g_data
    always_ff @(posedge i_clk) begin
      if (i_load) begin
        value_r <= i_value;
      end
    end
  end

  assign o_value = value_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |=> o_value == $past(i_value));
`endif

endmodule
