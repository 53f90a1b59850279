// Unit testbench of aq_tracker on the full build and on a build of four qubits, and of its
// bisector on its own

module tracker_tb;

  bit full_done;
  bit small_done;
  bit bisector_done;
  int full_errors;
  int small_errors;
  int bisector_errors;

  tracker_bench #(
      .NUM_QUBITS   (16),
      .RANDOM_CYCLES(60000)
  ) u_full (
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  tracker_bench #(
      .NUM_QUBITS   (4),
      .RANDOM_CYCLES(60000)
  ) u_small (
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  bisector_bench #(
      .VECTORS(50000)
  ) u_bisector (
      .done_o  (bisector_done),
      .errors_o(bisector_errors)
  );

  initial begin
    wait (full_done && small_done && bisector_done);
    if (full_errors != 0 || small_errors != 0 || bisector_errors != 0) begin
      $fatal(1, "tracker_tb FAILED");
    end
    $display("tracker_tb PASSED");
    $finish;
  end

endmodule
