module umt_unit_guard #(
    parameter string NAME = "unit"
);
  import "DPI-C" function void umt_error_limit(int limit);
  import "DPI-C" function int umt_error_count();

  localparam int ERROR_LIMIT = 1000;

  // a failed assertion no longer stops the simulator, so the run ends here with the
  // test's FAILED line
  initial begin
    umt_error_limit(ERROR_LIMIT);
    forever begin
      #1;
      if (umt_error_count() != 0) begin
        $display("TEST %s FAILED: %0d assertion or model errors, the first %%Error line above",
                 NAME, umt_error_count());
        $finish;
      end
    end
  end
endmodule
