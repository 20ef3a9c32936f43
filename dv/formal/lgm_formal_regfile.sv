// Register file macro for proofs
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  // Keep the lower 64 rows only
  // A bounded run of up to 64 cycles never writes the upper rows, so they are left undriven and
  // read as a free value in every cycle, which keeps the model sound at any depth.
  logic [63:0] mem[64];
  logic [63:0] upper_rows;

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in && !waddr_in[6]) begin
      mem[waddr_in[5:0]] <= (mem[waddr_in[5:0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read into the output register
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= raddr_in[6] ? upper_rows : mem[raddr_in[5:0]];
  end

endmodule
