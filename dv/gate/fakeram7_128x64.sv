// Simulation model of the ASAP7 fakeram7_128x64 macro for gate-level runs.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_r[128];

  // An unknown enable or address spoils the whole array, as a real macro could.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int word = 0; word < 128; word++) begin
        mem_r[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
