// =============================================================================
// tb_th_link.sv : link transmitter and receiver through a delay pipe
// =============================================================================

module tb_th_link #(
    parameter int unsigned WIDTH       = 40,
    parameter int unsigned DEPTH       = 8,
    parameter int unsigned MAX_CREDITS = 15,
    parameter int unsigned CYCLES      = 40000
);

  localparam int unsigned CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + DRAIN_CYCLES + 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_link: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic                tx_valid;
  logic [   WIDTH-1:0] tx_flit_in;
  logic                tx_ready;
  logic                tx_flitv;
  logic [   WIDTH-1:0] tx_flit;
  logic                tx_lcrdv;
  logic [CREDIT_W-1:0] tx_credits;

  logic                rx_enable;
  logic                rx_flitv;
  logic [   WIDTH-1:0] rx_flit;
  logic                rx_lcrdv;
  logic                rx_valid;
  logic [   WIDTH-1:0] rx_head;
  logic                rx_pop;

  th_link_tx #(
      .WIDTH      (WIDTH),
      .MAX_CREDITS(MAX_CREDITS)
  ) u_tx (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (tx_valid),
      .i_flit   (tx_flit_in),
      .o_ready  (tx_ready),
      .o_flitv  (tx_flitv),
      .o_flit   (tx_flit),
      .i_lcrdv  (tx_lcrdv),
      .o_credits(tx_credits)
  );

  th_link_rx #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rx (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(rx_enable),
      .i_flitv (rx_flitv),
      .i_flit  (rx_flit),
      .o_lcrdv (rx_lcrdv),
      .o_valid (rx_valid),
      .o_flit  (rx_head),
      .i_pop   (rx_pop)
  );

  // ---------------------------------------------------------------------------
  // Delay pipes
  // ---------------------------------------------------------------------------

  // In-order channels with at most one delivery per cycle
  typedef struct {
    int               due;
    logic [WIDTH-1:0] flit;
  } pipe_entry_t;

  pipe_entry_t flit_pipe       [$];
  pipe_entry_t credit_pipe     [$];
  int          flit_last_due;
  int          credit_last_due;

  function automatic int max_due(int earliest, int next_free);
    return (earliest > next_free) ? earliest : next_free;
  endfunction

  function automatic int unsigned pipe_delay(int unsigned stall_percent);
    if ($urandom_range(99) < stall_percent) return $urandom_range(40, 10);
    return $urandom_range(4);
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // Flits sent and not yet popped, in order
  logic        [WIDTH-1:0] scoreboard    [$];

  int unsigned             model_credits;
  int unsigned             model_owed;
  bit                      model_lcrdv;
  bit                      model_flitv;
  logic        [WIDTH-1:0] model_flit;
  int unsigned             rx_held;
  int unsigned             step;

  task automatic apply_reset(int unsigned length);
    rst_n     = 1'b0;
    rx_enable = 1'b0;
    tx_valid  = 1'b0;
    rx_pop    = 1'b0;
    rx_flitv  = 1'b0;
    tx_lcrdv  = 1'b0;
    repeat (length) @(negedge clk);
    flit_pipe.delete();
    credit_pipe.delete();
    scoreboard.delete();
    flit_last_due   = -1;
    credit_last_due = -1;
    model_credits   = 0;
    model_owed      = DEPTH;
    model_lcrdv     = 1'b0;
    model_flitv     = 1'b0;
    rx_held         = 0;
    step            = 0;
    rst_n           = 1'b1;
  endtask

  task automatic check_outputs();
    int unsigned in_flight;

    if (int'(tx_credits) != model_credits)
      $fatal(1, "tb_th_link: tx credits %0d, model %0d", tx_credits, model_credits);
    if (tx_ready != (model_credits != 0))
      $fatal(1, "tb_th_link: tx ready %b with %0d credits", tx_ready, model_credits);
    if (tx_flitv != model_flitv)
      $fatal(1, "tb_th_link: tx flitv %b, model %b", tx_flitv, model_flitv);
    if (model_flitv && tx_flit != model_flit)
      $fatal(1, "tb_th_link: tx flit %h, model %h", tx_flit, model_flit);
    if (rx_lcrdv != model_lcrdv)
      $fatal(1, "tb_th_link: rx lcrdv %b, model %b", rx_lcrdv, model_lcrdv);
    if (rx_valid != (rx_held != 0))
      $fatal(1, "tb_th_link: rx valid %b with %0d flits held", rx_valid, rx_held);
    if (rx_valid && rx_head != scoreboard[0])
      $fatal(1, "tb_th_link: rx head %h, expected %h", rx_head, scoreboard[0]);
    if (rx_held > DEPTH) $fatal(1, "tb_th_link: %0d flits held in %0d slots", rx_held, DEPTH);

    // Every receive slot is owed, on its way back as a credit, held by the
    // transmitter, on its way as a flit, or holding a flit.
    in_flight = model_credits + credit_pipe.size() + 32'(rx_lcrdv) +
        flit_pipe.size() + 32'(tx_flitv) + rx_held + model_owed;
    if (in_flight != DEPTH)
      $fatal(1, "tb_th_link: %0d credits in the loop, expected %0d", in_flight, DEPTH);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned enable_at;
    int unsigned send_percent;
    int unsigned pop_percent;
    int unsigned stall_percent;
    int unsigned sent;
    int unsigned received;
    int unsigned resets;
    int unsigned early_attempts;
    int unsigned buffer_full_cycles;
    int unsigned credit_starved;
    int unsigned credits_at_max;
    int unsigned ramp_credits;
    bit send;
    bit deliver_credit;
    pipe_entry_t entry;

    sent = 0;
    received = 0;
    resets = 0;
    early_attempts = 0;
    buffer_full_cycles = 0;
    credit_starved = 0;
    credits_at_max = 0;
    send_percent = 70;
    pop_percent = 70;
    stall_percent = 2;
    tx_lcrdv = 1'b0;
    rx_flitv = 1'b0;
    rx_flit = '0;
    tx_flit_in = '0;

    apply_reset(3);
    resets++;
    enable_at = $urandom_range(60);
    ramp_credits = 0;

    for (int unsigned n = 0; n < CYCLES + DRAIN_CYCLES; n++) begin
      bit draining;
      draining = (n >= CYCLES);

      // Mid-traffic reset of both ends and the channel
      if (!draining && $urandom_range(3999) == 0) begin
        apply_reset($urandom_range(4, 1));
        resets++;
        enable_at = $urandom_range(60);
        ramp_credits = 0;
      end

      if ($urandom_range(199) == 0) begin
        send_percent  = $urandom_range(100, 10);
        pop_percent   = $urandom_range(100);
        stall_percent = ($urandom_range(1) == 1) ? 0 : $urandom_range(10);
      end

      check_outputs();

      // Nothing credited before the enable, then one credit per cycle
      if (step < enable_at && (rx_lcrdv || tx_credits != 0))
        $fatal(1, "tb_th_link: credit before enable");
      if (rx_enable && ramp_credits < DEPTH) begin
        if (step > enable_at && !rx_lcrdv) $fatal(1, "tb_th_link: credit ramp paused");
        if (rx_lcrdv) ramp_credits++;
      end
      if (rx_held == DEPTH) buffer_full_cycles++;
      if (model_credits == MAX_CREDITS) credits_at_max++;

      // Channel capture
      if (tx_flitv) begin
        entry.due     = max_due(int'(step + pipe_delay(stall_percent)), flit_last_due + 1);
        entry.flit    = tx_flit;
        flit_last_due = entry.due;
        flit_pipe.push_back(entry);
      end
      if (rx_lcrdv) begin
        entry.due       = max_due(int'(step + pipe_delay(stall_percent)), credit_last_due + 1);
        entry.flit      = '0;
        credit_last_due = entry.due;
        credit_pipe.push_back(entry);
      end

      // Channel delivery
      rx_flitv = (flit_pipe.size() != 0) && (flit_pipe[0].due <= int'(step));
      if (rx_flitv) begin
        rx_flit = flit_pipe[0].flit;
        void'(flit_pipe.pop_front());
      end else begin
        rx_flit = WIDTH'($urandom());
      end
      deliver_credit = (credit_pipe.size() != 0) && (credit_pipe[0].due <= int'(step));
      tx_lcrdv = deliver_credit;
      if (deliver_credit) void'(credit_pipe.pop_front());

      // Producer and consumer. The producer also tries to send before any
      // credit has arrived, including the first cycle after reset.
      rx_enable  = (step >= enable_at);
      tx_valid   = !draining && (($urandom_range(99) < send_percent) || step == 0);
      tx_flit_in = (WIDTH'($urandom()) << 16) | WIDTH'(sent & 16'hffff);
      rx_pop     = (rx_held != 0) && ($urandom_range(99) < (draining ? 100 : pop_percent));
      if (tx_valid && model_credits == 0) begin
        if (step < enable_at) early_attempts++;
        else credit_starved++;
      end

      // Model update across the edge
      @(negedge clk);
      send        = tx_valid && (model_credits != 0);
      model_flitv = send;
      if (send) begin
        model_flit = tx_flit_in;
        scoreboard.push_back(tx_flit_in);
        sent++;
      end
      model_credits = model_credits - 32'(send) + 32'(deliver_credit);
      if (model_credits > MAX_CREDITS) $fatal(1, "tb_th_link: more credits than the counter holds");

      if (rx_pop) begin
        void'(scoreboard.pop_front());
        received++;
      end
      rx_held     = rx_held + 32'(rx_flitv) - 32'(rx_pop);
      model_lcrdv = rx_enable && (model_owed != 0);
      model_owed  = model_owed - 32'(model_lcrdv) + 32'(rx_pop);
      step++;
    end

    // After the drain every credit is back with the transmitter
    check_outputs();
    if (scoreboard.size() != 0 || flit_pipe.size() != 0 || rx_held != 0)
      $fatal(1, "tb_th_link: %0d flits not delivered after the drain", scoreboard.size());
    if (model_credits != ((DEPTH < MAX_CREDITS) ? DEPTH : MAX_CREDITS))
      $fatal(1, "tb_th_link: %0d credits at the transmitter after the drain", model_credits);

    if (buffer_full_cycles == 0 || credit_starved == 0 || early_attempts == 0 || resets < 3 ||
        (DEPTH >= MAX_CREDITS && credits_at_max == 0))
      $fatal(
          1,
          "tb_th_link: corners missed (full %0d, starved %0d, early %0d, resets %0d, max %0d)",
          buffer_full_cycles,
          credit_starved,
          early_attempts,
          resets,
          credits_at_max
      );

    $display("tb_th_link: DEPTH %0d MAX_CREDITS %0d, %0d flits, %0d cycles buffer full, %0d resets",
             DEPTH, MAX_CREDITS, received, buffer_full_cycles, resets);
    $display("PASS tb_th_link");
    $finish;
  end

endmodule
