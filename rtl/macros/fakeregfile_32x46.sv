// Simulation model of fakeregfile_32x46

// Synthesis and elaboration keep the macro as a black box, the body is for simulation only
(* blackbox *)
module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  lgm_macro_regfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .*
  );

endmodule
