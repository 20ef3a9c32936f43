// Unit testbench helpers
package lgm_unit_pkg;

  // Draw random words, 32 bits at a time from the low end
  class random_bits #(
      int unsigned WIDTH = 32
  );
    static function logic [WIDTH-1:0] draw();
      logic [WIDTH+31:0] word;
      for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom();
      return word[WIDTH-1:0];
    endfunction
  endclass

  // Print the verdict and end the run
  task automatic end_test(input bit failed);
    if (failed) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  endtask

endpackage
