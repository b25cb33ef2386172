module tb_ram;

  localparam int unsigned INSTANCES = 7;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [INSTANCES-1:0] done;
  int                   checks[INSTANCES];
  int                   same_address_checks[INSTANCES];
  int                   errors[INSTANCES];

  // flops
  tb_ram_1r1w_check #(.DEPTH(64), .WIDTH(40), .STREAM(0)) u_1r1w_flops (
    .clk                (clk),
    .done               (done[0]),
    .checks             (checks[0]),
    .same_address_checks(same_address_checks[0]),
    .errors             (errors[0])
  );

  tb_ram_1p_check #(.DEPTH(128), .WIDTH(28), .STREAM(1)) u_1p_flops (
    .clk                (clk),
    .done               (done[1]),
    .checks             (checks[1]),
    .same_address_checks(same_address_checks[1]),
    .errors             (errors[1])
  );

  // register-file macros, two deep and two wide, then one padded
  tb_ram_1r1w_check #(.DEPTH(256), .WIDTH(76), .STREAM(2)) u_1r1w_macros (
    .clk                (clk),
    .done               (done[2]),
    .checks             (checks[2]),
    .same_address_checks(same_address_checks[2]),
    .errors             (errors[2])
  );

  tb_ram_1r1w_check #(.DEPTH(128), .WIDTH(40), .STREAM(3)) u_1r1w_macro_padded (
    .clk                (clk),
    .done               (done[3]),
    .checks             (checks[3]),
    .same_address_checks(same_address_checks[3]),
    .errors             (errors[3])
  );

  // one-port macros, 256 deep and 2048 deep
  tb_ram_1p_check #(.DEPTH(256), .WIDTH(44), .STREAM(4)) u_1p_small_macros (
    .clk                (clk),
    .done               (done[4]),
    .checks             (checks[4]),
    .same_address_checks(same_address_checks[4]),
    .errors             (errors[4])
  );

  tb_ram_1p_check #(.DEPTH(4096), .WIDTH(20), .STREAM(5)) u_1p_large_deep (
    .clk                (clk),
    .done               (done[5]),
    .checks             (checks[5]),
    .same_address_checks(same_address_checks[5]),
    .errors             (errors[5])
  );

  tb_ram_1p_check #(.DEPTH(2048), .WIDTH(80), .STREAM(6)) u_1p_large_wide (
    .clk                (clk),
    .done               (done[6]),
    .checks             (checks[6]),
    .same_address_checks(same_address_checks[6]),
    .errors             (errors[6])
  );

  initial begin
    int total_checks;
    int total_errors;

    fork
      wait (&done);
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $fatal(1, "watchdog: RAM checks did not finish");
      end
    join_any

    total_checks = 0;
    total_errors = 0;
    for (int index = 0; index < INSTANCES; index++) begin
      $display("instance %0d: %0d checks, %0d read-during-write, %0d errors", index,
               checks[index], same_address_checks[index], errors[index]);
      if (checks[index] == 0 || same_address_checks[index] == 0) begin
        $error("instance %0d ran no read-during-write check", index);
        total_errors++;
      end
      total_checks += checks[index];
      total_errors += errors[index];
    end

    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors in %0d checks", total_errors, total_checks);
    end
    $finish;
  end

endmodule
