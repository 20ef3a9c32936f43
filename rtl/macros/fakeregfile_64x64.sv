// Simulation model of fakeregfile_64x64

// Synthesis and elaboration keep the macro as a black box, the body is for simulation only
(* blackbox *)
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  lgm_macro_regfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .*
  );

endmodule
