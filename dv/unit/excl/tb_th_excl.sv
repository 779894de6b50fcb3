// =============================================================================
// tb_th_excl.sv : th_excl against a serialized monitor model
// =============================================================================

module tb_th_excl #(
    parameter int unsigned RANDOM_PASSES = 30000
);

  import th_pkg::*;

  localparam int unsigned LPIDS = 64;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_PASSES * 2 + 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n = 1'b0;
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_excl: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic       p1_valid;
  line_addr_t p1_addr;
  node_id_t   p1_src;
  lpid_t      p1_lpid;
  logic       p2_excl;
  logic       p2_snoopable;
  logic       p2_sf_hit;
  presence_t  p2_presence;
  logic       p2_pass;
  logic       p3_valid;
  logic       p3_excl_load;
  logic       p3_write;
  line_addr_t p3_addr;
  lpid_t      p3_lpid;

  th_excl u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_p1_valid    (p1_valid),
      .i_p1_addr     (p1_addr),
      .i_p1_src      (p1_src),
      .i_p1_lpid     (p1_lpid),
      .i_p2_excl     (p2_excl),
      .i_p2_snoopable(p2_snoopable),
      .i_p2_sf_hit   (p2_sf_hit),
      .i_p2_presence (p2_presence),
      .o_p2_pass     (p2_pass),
      .i_p3_valid    (p3_valid),
      .i_p3_excl_load(p3_excl_load),
      .i_p3_write    (p3_write),
      .i_p3_addr     (p3_addr),
      .i_p3_lpid     (p3_lpid),
      .i_p3_copy_back(1'b0),
      .i_p3_trk      ('0),
      .i_cb_valid    (1'b0),
      .i_cb_trk      ('0),
      .i_cb_dirty    (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Passes and the monitor model
  // ---------------------------------------------------------------------------

  typedef enum int {
    KIND_READ,
    KIND_WRITE,
    KIND_LOAD,         // non-snoopable exclusive load
    KIND_STORE,        // non-snoopable exclusive store
    KIND_SNOOP_LOAD,   // snoopable exclusive load
    KIND_SNOOP_STORE,  // snoopable exclusive store
    KIND_PROBE         // non-snoopable exclusive store aborted at P3
  } kind_e;

  typedef struct {
    bit         valid;
    kind_e      kind;
    line_addr_t addr;
    lpid_t      lpid;
    bit         sf_hit;
    presence_t  presence;
    bit         pass;
  } pass_t;

  pass_t       stage1;
  pass_t       stage2;
  pass_t       stage3;

  // Committed monitor state, in serialization order
  bit          model_valid          [LPIDS];
  line_addr_t  model_addr           [LPIDS];

  int unsigned checks = 0;
  int unsigned store_passes = 0;
  int unsigned store_fails = 0;
  int unsigned snoop_passes = 0;
  int unsigned snoop_fails = 0;
  int unsigned probe_passes = 0;
  int unsigned writes_committed = 0;

  function automatic bit is_excl(kind_e kind);
    return kind inside {KIND_LOAD, KIND_STORE, KIND_SNOOP_LOAD, KIND_SNOOP_STORE, KIND_PROBE};
  endfunction

  function automatic bit is_snoopable(kind_e kind);
    return kind inside {KIND_SNOOP_LOAD, KIND_SNOOP_STORE};
  endfunction

  function automatic bit is_store(kind_e kind);
    return kind inside {KIND_STORE, KIND_SNOOP_STORE};
  endfunction

  function automatic node_id_t source_of(lpid_t lpid);
    return node_id_t'(lpid) >> 1;
  endfunction

  function automatic bit writes(pass_t pass);
    return (pass.kind == KIND_WRITE) || (is_store(pass.kind) && pass.pass);
  endfunction

  function automatic bit expected_pass(pass_t pass);
    if (is_snoopable(pass.kind))
      return pass.sf_hit && pass.presence[cluster_t'(source_of(pass.lpid))];
    return model_valid[pass.lpid] && (model_addr[pass.lpid] == pass.addr);
  endfunction

  function automatic void model_commit(pass_t pass);
    if (!pass.valid || pass.kind == KIND_PROBE) return;
    if (pass.kind == KIND_LOAD) begin
      model_valid[pass.lpid] = 1'b1;
      model_addr[pass.lpid]  = pass.addr;
    end
    if (writes(pass)) begin
      writes_committed++;
      for (int l = 0; l < LPIDS; l++) begin
        if (lpid_t'(l) != pass.lpid && model_valid[l] && model_addr[l] == pass.addr)
          model_valid[l] = 1'b0;
      end
      if (pass.kind == KIND_STORE) model_valid[pass.lpid] = 1'b0;
    end
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < LPIDS; l++) model_valid[l] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline driver
  // ---------------------------------------------------------------------------

  pass_t bubble;

  task automatic drive_idle();
    p1_valid     = 1'b0;
    p1_addr      = line_addr_t'({$urandom(), $urandom()});
    p1_src       = node_id_t'($urandom());
    p1_lpid      = lpid_t'($urandom());
    p2_excl      = 1'b0;
    p2_snoopable = 1'($urandom());
    p2_sf_hit    = 1'($urandom());
    p2_presence  = presence_t'($urandom());
    p3_valid     = 1'b0;
    p3_excl_load = 1'b0;
    p3_write     = 1'b0;
    p3_addr      = line_addr_t'({$urandom(), $urandom()});
    p3_lpid      = lpid_t'($urandom());
  endtask

  // One cycle: the new pass enters P1 and the others move on. The pass in P3
  // is serialized ahead of the one in P2, so it is committed to the model
  // before the P2 decision is checked.
  task automatic step(pass_t incoming);
    stage3 = stage2;
    stage2 = stage1;
    stage1 = incoming;

    if (stage1.valid && ((stage2.valid && stage2.addr == stage1.addr) ||
                         (stage3.valid && stage3.addr == stage1.addr)))
      $fatal(1, "tb_th_excl: stimulus put two passes to one line in flight");

    drive_idle();
    if (stage1.valid) begin
      p1_valid = 1'b1;
      p1_addr  = stage1.addr;
      p1_src   = source_of(stage1.lpid);
      p1_lpid  = stage1.lpid;
    end
    if (stage2.valid) begin
      p2_excl      = is_excl(stage2.kind);
      p2_snoopable = is_snoopable(stage2.kind);
      p2_sf_hit    = stage2.sf_hit;
      p2_presence  = stage2.presence;
    end
    if (stage3.valid && stage3.kind != KIND_PROBE) begin
      p3_valid     = 1'b1;
      p3_excl_load = (stage3.kind == KIND_LOAD);
      p3_write     = writes(stage3);
      p3_addr      = stage3.addr;
      p3_lpid      = stage3.lpid;
    end

    model_commit(stage3);

    #1;
    if (stage2.valid) begin
      stage2.pass = is_excl(stage2.kind) ? expected_pass(stage2) : 1'b0;
      checks++;
      if (p2_pass !== stage2.pass)
        $fatal(
            1,
            "tb_th_excl: cycle %0d kind %s lpid %0d line %h: pass %b, model %b",
            cycle,
            stage2.kind.name(),
            stage2.lpid,
            stage2.addr,
            p2_pass,
            stage2.pass
        );
      if (stage2.kind == KIND_STORE) begin
        if (stage2.pass) store_passes++;
        else store_fails++;
      end
      if (stage2.kind == KIND_SNOOP_STORE) begin
        if (stage2.pass) snoop_passes++;
        else snoop_fails++;
      end
      if (stage2.kind == KIND_PROBE && stage2.pass) probe_passes++;
    end else if (p2_pass !== 1'b0) begin
      $fatal(1, "tb_th_excl: cycle %0d pass asserted with no exclusive in P2", cycle);
    end

    @(negedge clk);
  endtask

  task automatic flush();
    repeat (3) step(bubble);
  endtask

  function automatic pass_t make(kind_e kind, lpid_t lpid, line_addr_t addr);
    pass_t pass;
    pass          = bubble;
    pass.valid    = 1'b1;
    pass.kind     = kind;
    pass.lpid     = lpid;
    pass.addr     = addr;
    pass.sf_hit   = 1'b1;
    pass.presence = presence_t'($urandom());
    return pass;
  endfunction

  // Snoopable store with the requester present or absent in the SF
  function automatic pass_t make_snoop_store(lpid_t lpid, line_addr_t addr, bit present, bit hit);
    pass_t pass;
    pass = make(KIND_SNOOP_STORE, lpid, addr);
    pass.sf_hit = hit;
    pass.presence[cluster_t'(source_of(lpid))] = present;
    return pass;
  endfunction

  task automatic apply_reset();
    rst_n  = 1'b0;
    stage1 = bubble;
    stage2 = bubble;
    stage3 = bubble;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Probe one LPID without changing the monitor
  task automatic probe(lpid_t lpid, line_addr_t addr);
    step(make(KIND_PROBE, lpid, addr));
    flush();
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  localparam line_addr_t LINE_A = 42'h0AA_0000_1000;
  localparam line_addr_t LINE_B = 42'h0BB_0000_2000;
  localparam line_addr_t LINE_C = 42'h0CC_0000_3000;

  // Two LPIDs load a line and race their stores. The first store passes and
  // clears the other entry, so exactly one succeeds.
  task automatic race(lpid_t first, lpid_t second, line_addr_t addr, int unsigned gap);
    int unsigned passes_before;
    passes_before = store_passes;
    step(make(KIND_LOAD, first, addr));
    step(make(KIND_LOAD, second, addr ^ 42'h1));
    step(make(KIND_READ, first, addr ^ 42'h2));
    step(make(KIND_LOAD, second, addr));
    repeat (2) step(bubble);
    step(make(KIND_STORE, first, addr));
    repeat (gap) step(bubble);
    step(make(KIND_STORE, second, addr));
    flush();
    if (store_passes - passes_before != 1)
      $fatal(1, "tb_th_excl: race on %h let %0d stores pass", addr, store_passes - passes_before);
  endtask

  task automatic directed();
    int unsigned fails_before;

    // Race, both orders and minimum spacing
    race(6'd5, 6'd9, LINE_A, 2);
    race(6'd9, 6'd5, LINE_A, 2);
    race(6'd63, 6'd0, LINE_B, 7);

    // A plain write from a third LPID clears both entries
    fails_before = store_fails;
    step(make(KIND_LOAD, 6'd1, LINE_C));
    step(make(KIND_LOAD, 6'd2, LINE_A));
    step(make(KIND_LOAD, 6'd3, LINE_B));
    step(make(KIND_LOAD, 6'd2, LINE_C));
    repeat (2) step(bubble);
    step(make(KIND_WRITE, 6'd40, LINE_C));
    repeat (2) step(bubble);
    step(make(KIND_STORE, 6'd1, LINE_C));
    repeat (2) step(bubble);
    step(make(KIND_STORE, 6'd2, LINE_C));
    flush();
    if (store_fails - fails_before != 2) $fatal(1, "tb_th_excl: write did not clear both monitors");

    // A plain write from the monitoring LPID keeps its own entry
    step(make(KIND_LOAD, 6'd7, LINE_A));
    repeat (2) step(bubble);
    step(make(KIND_WRITE, 6'd7, LINE_A));
    repeat (2) step(bubble);
    step(make(KIND_STORE, 6'd7, LINE_A));
    flush();

    // An atomic or other write to another line leaves the entry alone
    step(make(KIND_LOAD, 6'd8, LINE_A));
    step(make(KIND_WRITE, 6'd9, LINE_B));
    step(make(KIND_WRITE, 6'd10, LINE_C));
    step(make(KIND_STORE, 6'd8, LINE_A));
    flush();

    // The pass in P3 rewrites the entry a store in P2 relies on: the LPID
    // moves its monitor to B one cycle before storing to A.
    step(make(KIND_LOAD, 6'd11, LINE_A));
    repeat (2) step(bubble);
    step(make(KIND_LOAD, 6'd11, LINE_B));
    step(make(KIND_STORE, 6'd11, LINE_A));
    flush();
    probe(6'd11, LINE_B);

    // A store from the same LPID to another line, one cycle ahead, clears it
    step(make(KIND_LOAD, 6'd12, LINE_A));
    step(make(KIND_LOAD, 6'd12, LINE_B));
    repeat (2) step(bubble);
    step(make_snoop_store(6'd12, LINE_C, 1'b1, 1'b1));
    step(make(KIND_STORE, 6'd12, LINE_B));
    flush();

    // The entry is rewritten on the edge after the P1 compare, and again on
    // the edge after P2: a write to the old line must not clear the new one.
    step(make(KIND_LOAD, 6'd13, LINE_B));
    repeat (2) step(bubble);
    step(make(KIND_LOAD, 6'd13, LINE_A));
    step(bubble);
    step(make(KIND_WRITE, 6'd20, LINE_B));
    flush();
    probe(6'd13, LINE_A);
    step(make(KIND_LOAD, 6'd14, LINE_B));
    repeat (2) step(bubble);
    step(make(KIND_LOAD, 6'd14, LINE_A));
    step(make(KIND_WRITE, 6'd21, LINE_B));
    flush();
    probe(6'd14, LINE_A);

    // Snoopable stores follow the SF presence only
    step(make_snoop_store(6'd30, LINE_A, 1'b1, 1'b1));
    step(make_snoop_store(6'd31, LINE_B, 1'b0, 1'b1));
    step(make_snoop_store(6'd32, LINE_C, 1'b1, 1'b0));
    flush();

    // An aborted pass changes nothing
    step(make(KIND_LOAD, 6'd15, LINE_A));
    repeat (2) step(bubble);
    begin
      pass_t aborted;
      aborted = make(KIND_WRITE, 6'd16, LINE_A);
      aborted.kind = KIND_PROBE;
      step(aborted);
    end
    flush();
    probe(6'd15, LINE_A);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  line_addr_t lines[6];

  function automatic pass_t random_pass();
    pass_t       pass;
    int unsigned pick;
    line_addr_t  addr;
    kind_e       kind;

    if ($urandom_range(9) == 0) return bubble;

    // Skip lines in flight, as the hazard logic would hold them back
    for (int tries = 0; tries < 8; tries++) begin
      addr = lines[$urandom_range(5)];
      if (!(stage1.valid && stage1.addr == addr) && !(stage2.valid && stage2.addr == addr)) break;
      if (tries == 7) return bubble;
    end

    pick = $urandom_range(99);
    if (pick < 30) kind = KIND_LOAD;
    else if (pick < 60) kind = KIND_STORE;
    else if (pick < 70) kind = KIND_WRITE;
    else if (pick < 75) kind = KIND_READ;
    else if (pick < 80) kind = KIND_SNOOP_LOAD;
    else if (pick < 90) kind = KIND_SNOOP_STORE;
    else kind = KIND_PROBE;

    // A few LPIDs share most traffic so entries collide
    pass = make(kind, ($urandom_range(3) == 0) ? lpid_t'($urandom()) : lpid_t'($urandom_range(7)),
                addr);
    pass.sf_hit = ($urandom_range(4) != 0);
    return pass;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    bubble = '{
        valid: 1'b0,
        kind: KIND_READ,
        addr: '0,
        lpid: '0,
        sf_hit: 1'b0,
        presence: '0,
        pass: 1'b0
    };

    for (int i = 0; i < 6; i++) lines[i] = line_addr_t'({$urandom(), $urandom()});
    lines[5] = lines[4] ^ 42'h1;

    @(negedge clk);
    apply_reset();
    directed();

    for (int unsigned n = 0; n < RANDOM_PASSES; n++) begin
      step(random_pass());

      // Mid-traffic reset, with a pass on the first cycle after it
      if (n == RANDOM_PASSES / 2) begin
        apply_reset();
        step(make(KIND_STORE, 6'd3, lines[0]));
        step(make(KIND_LOAD, 6'd3, lines[1]));
      end
    end
    flush();

    // Every LPID still monitoring must be visible, and no other
    for (int l = 0; l < LPIDS; l++) begin
      for (int i = 0; i < 6; i++) probe(lpid_t'(l), lines[i]);
    end

    if (store_passes < 500 || store_fails < 500 || snoop_passes < 100 || snoop_fails < 100 ||
        probe_passes < 50)
      $fatal(
          1,
          "tb_th_excl: weak coverage: stores %0d/%0d snoop %0d/%0d probes %0d",
          store_passes,
          store_fails,
          snoop_passes,
          snoop_fails,
          probe_passes
      );

    $display("tb_th_excl: %0d checks, store pass %0d fail %0d, snoop pass %0d fail %0d, %0d writes",
             checks, store_passes, store_fails, snoop_passes, snoop_fails, writes_committed);
    $display("PASS tb_th_excl");
    $finish;
  end

endmodule
