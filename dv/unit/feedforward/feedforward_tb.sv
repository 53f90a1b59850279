// Unit testbench of aq_feedforward on the full build and on a build of four qubits

module feedforward_tb;

  bit full_done;
  bit small_done;
  int full_errors;
  int small_errors;

  feedforward_bench #(
      .NUM_QUBITS   (16),
      .RANDOM_CYCLES(20000)
  ) u_full (
      .done_o  (full_done),
      .errors_o(full_errors)
  );

  feedforward_bench #(
      .NUM_QUBITS   (4),
      .RANDOM_CYCLES(12000)
  ) u_small (
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  initial begin
    wait (full_done && small_done);
    if (full_errors != 0 || small_errors != 0) begin
      $fatal(1, "feedforward_tb FAILED");
    end
    $display("feedforward_tb PASSED");
    $finish;
  end

endmodule
