// Simulation model of the ASAP7 fakeregfile_32x46 macro (one read, one write port) for gate-level runs.
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem_r[32];

  // WRITE
  // An unknown enable or address spoils the whole array.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < 32; word++) begin
        mem_r[word] <= 'x;
      end
    end else if (wen_in) begin
      for (int bit_index = 0; bit_index < 46; bit_index++) begin
        if (wmask_in[bit_index]) begin
          mem_r[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  // READ
  // A read of the word written in the same cycle returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
