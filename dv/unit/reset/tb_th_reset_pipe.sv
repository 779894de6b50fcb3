// =============================================================================
// tb_th_reset_pipe.sv : reset copies, port gate and credit hold
// =============================================================================

module tb_th_reset_pipe #(
    parameter int unsigned COPIES       = 5,
    parameter int unsigned CREDIT_PORTS = 2,
    parameter int unsigned PULSES       = 2000
);

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------

  logic                    clk;
  logic                    rst_n;
  logic [      COPIES-1:0] unit_rst_n;
  logic                    ports_open;
  logic [CREDIT_PORTS-1:0] credit_in;
  logic [CREDIT_PORTS-1:0] credit_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  th_reset_pipe #(
      .COPIES      (COPIES),
      .CREDIT_PORTS(CREDIT_PORTS)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_rst_n     (unit_rst_n),
      .o_ports_open(ports_open),
      .i_credit    (credit_in),
      .o_credit    (credit_out)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // The partner counts the credits it has returned since its own reset, and
  // the unit behind the pipe those it has taken since its reset. Both are
  // reset by the same pulse, the unit two cycles later.
  logic [1:0] rst_seen;
  int         edges = 0;
  int         errors = 0;
  int         given  [CREDIT_PORTS];
  int         taken  [CREDIT_PORTS];
  int         held_most = 0;

  task automatic fail(input string message);
    errors++;
    if (errors < 10) $display("ERROR edge %0d: %s", edges, message);
  endtask

  always @(posedge clk) begin
    logic expect_open;
    expect_open = rst_n && rst_seen[0] && rst_seen[1];
    if (ports_open !== expect_open)
      fail($sformatf("ports open %b, expected %b", ports_open, expect_open));
    if (edges >= 2 && unit_rst_n !== {COPIES{rst_seen[1]}})
      fail($sformatf("unit resets %b, expected all %b", unit_rst_n, rst_seen[1]));
    for (int p = 0; p < int'(CREDIT_PORTS); p++) begin
      if (!rst_n) given[p] = 0;
      else if (credit_in[p]) given[p]++;
      if (!unit_rst_n[0]) taken[p] = 0;
      else if (credit_out[p]) taken[p]++;
      if (given[p] - taken[p] > held_most) held_most = given[p] - taken[p];
    end
    rst_seen = {rst_seen[0], rst_n};
    edges++;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Inputs change at the falling edge. Credits are returned at random
  // whenever the partner is out of reset, the two cycles after a release
  // included, and stop for a few cycles before each count check.
  task automatic draw_credits();
    for (int p = 0; p < int'(CREDIT_PORTS); p++) credit_in[p] = rst_n && ($urandom_range(1) == 1);
  endtask

  task automatic cycles_with_credits(int count);
    repeat (count) begin
      @(negedge clk);
      draw_credits();
    end
  endtask

  task automatic check_counts(int pulse);
    @(negedge clk);
    credit_in = '0;
    repeat (4) @(negedge clk);
    for (int p = 0; p < int'(CREDIT_PORTS); p++)
      if (given[p] != taken[p])
        fail($sformatf("pulse %0d port %0d: %0d credits returned, %0d reached the unit", pulse, p,
                       given[p], taken[p]));
  endtask

  initial begin
    rst_n     = 1'b0;
    credit_in = '0;
    rst_seen  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    draw_credits();
    cycles_with_credits(20);
    check_counts(0);

    for (int pulse = 1; pulse <= int'(PULSES); pulse++) begin
      @(negedge clk);
      credit_in = '0;
      rst_n = 1'b0;
      repeat ($urandom_range(5, 1) - 1) @(negedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      draw_credits();
      cycles_with_credits($urandom_range(40, 1));
      check_counts(pulse);
    end

    $display("tb_th_reset_pipe: %0d edges, at most %0d credits held", edges, held_most);
    if (held_most != 2) fail($sformatf("at most %0d credits held, expected 2", held_most));
    if (errors != 0) $fatal(1, "tb_th_reset_pipe: %0d errors", errors);
    $display("PASS tb_th_reset_pipe");
    $finish;
  end

endmodule
