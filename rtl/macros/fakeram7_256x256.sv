// Simulation model of fakeram7_256x256

// Synthesis and elaboration keep the macro as a black box, the body is for simulation only
(* blackbox *)
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  lgm_macro_ram #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .*
  );

endmodule
