// =============================================================================
// th_ref_feature_pkg.sv : reference model of the feature flows
// =============================================================================

package th_ref_feature_pkg;
  import th_pkg::*;
  import th_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Atomic kinds and sizes
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ATOMIC_KIND_STORE   = 2'd0,
    ATOMIC_KIND_LOAD    = 2'd1,
    ATOMIC_KIND_SWAP    = 2'd2,
    ATOMIC_KIND_COMPARE = 2'd3
  } atomic_kind_e;

  localparam int unsigned MAX_COMPARE_BYTES = 32;
  localparam int unsigned MAX_VALUE_BYTES = 8;

  typedef logic [MAX_VALUE_BYTES*8-1:0] value_t;

  // Byte window inside one line
  typedef struct packed {
    logic [6:0] first;
    logic [6:0] count;
  } window_t;

  function automatic atomic_kind_e atomic_kind(req_opcode_e opcode);
    if (opcode == REQ_ATOMIC_COMPARE) return ATOMIC_KIND_COMPARE;
    if (opcode == REQ_ATOMIC_SWAP) return ATOMIC_KIND_SWAP;
    if (opcode inside {[REQ_ATOMIC_LOAD_ADD : REQ_ATOMIC_LOAD_UMIN]}) return ATOMIC_KIND_LOAD;
    return ATOMIC_KIND_STORE;
  endfunction

  function automatic atomic_op_e atomic_op(req_opcode_e opcode);
    return atomic_op_e'(opcode[2:0]);
  endfunction

  function automatic req_opcode_e atomic_opcode(atomic_kind_e kind, atomic_op_e op);
    case (kind)
      ATOMIC_KIND_STORE:   return req_opcode_e'({4'b1000, op});
      ATOMIC_KIND_LOAD:    return req_opcode_e'({4'b1001, op});
      ATOMIC_KIND_SWAP:    return REQ_ATOMIC_SWAP;
      default:             return REQ_ATOMIC_COMPARE;
    endcase
  endfunction

  function automatic int size_bytes(req_size_e size);
    return 1 << int'(size);
  endfunction

  // Sizes of section 2.2: 1 to 8 bytes aligned, or AtomicCompare 2 to 32
  // bytes with the address aligned to half the size.
  function automatic logic atomic_legal(req_opcode_e opcode, req_size_e size, logic [5:0] offset);
    int bytes;
    bytes = size_bytes(size);
    if (!is_atomic(opcode)) return 1'b0;
    if (opcode == REQ_ATOMIC_COMPARE)
      return bytes >= 2 && bytes <= int'(MAX_COMPARE_BYTES) && int'(offset) % (bytes / 2) == 0;
    return bytes <= int'(MAX_VALUE_BYTES) && int'(offset) % bytes == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Operand windows
  // ---------------------------------------------------------------------------

  function automatic window_t make_window(int first, int count);
    window_t w;
    w.first = 7'(first);
    w.count = 7'(count);
    return w;
  endfunction

  // Bytes the requester's write data covers
  function automatic window_t outbound_window(req_opcode_e opcode, req_size_e size,
                                              logic [5:0] offset);
    int bytes;
    bytes = size_bytes(size);
    if (opcode == REQ_ATOMIC_COMPARE) return make_window(int'(offset) / bytes * bytes, bytes);
    return make_window(int'(offset), bytes);
  endfunction

  // Bytes of memory read, compared and returned as the old value
  function automatic window_t inbound_window(req_opcode_e opcode, req_size_e size,
                                             logic [5:0] offset);
    int bytes;
    bytes = size_bytes(size);
    if (opcode == REQ_ATOMIC_COMPARE) return make_window(int'(offset), bytes / 2);
    return make_window(int'(offset), bytes);
  endfunction

  // The swap half of an AtomicCompare window is the half not at Addr.
  function automatic window_t swap_window(req_size_e size, logic [5:0] offset);
    window_t outbound;
    int      half;
    outbound = outbound_window(REQ_ATOMIC_COMPARE, size, offset);
    half     = size_bytes(size) / 2;
    if (int'(offset) == int'(outbound.first)) return make_window(int'(outbound.first) + half, half);
    return make_window(int'(outbound.first), half);
  endfunction

  function automatic line_be_t window_be(window_t w);
    line_be_t be;
    be = '0;
    for (int b = 0; b < int'(w.count); b++) be[int'(w.first)+b] = 1'b1;
    return be;
  endfunction

  // ---------------------------------------------------------------------------
  // Little-endian values in a line
  // ---------------------------------------------------------------------------

  function automatic value_t get_value(line_t line, int first, int count);
    value_t value;
    value = '0;
    for (int b = 0; b < count; b++) value[8*b+:8] = line[8*(first+b)+:8];
    return value;
  endfunction

  function automatic line_t put_value(line_t line, int first, int count, value_t value);
    line_t result;
    result = line;
    for (int b = 0; b < count; b++) result[8*(first+b)+:8] = value[8*b+:8];
    return result;
  endfunction

  function automatic line_t copy_bytes(line_t line, line_t source, int to, int from, int count);
    line_t result;
    result = line;
    for (int b = 0; b < count; b++) result[8*(to+b)+:8] = source[8*(from+b)+:8];
    return result;
  endfunction

  function automatic value_t value_mask(int bytes);
    value_t mask;
    mask = '0;
    for (int b = 0; b < bytes; b++) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // Two's complement of the operand size, widened to 64 bits
  function automatic longint signed_value(value_t value, int bytes);
    int shift;
    shift = 64 - 8 * bytes;
    return longint'(value << shift) >>> shift;
  endfunction

  // ---------------------------------------------------------------------------
  // The eight operations
  // ---------------------------------------------------------------------------

  function automatic value_t atomic_alu(atomic_op_e op, value_t old, value_t operand, int bytes);
    value_t mask;
    value_t a;
    value_t b;
    value_t result;
    mask = value_mask(bytes);
    a    = old & mask;
    b    = operand & mask;
    case (op)
      ATOMIC_ADD:  result = a + b;
      ATOMIC_CLR:  result = a & ~b;
      ATOMIC_EOR:  result = a ^ b;
      ATOMIC_SET:  result = a | b;
      ATOMIC_SMAX: result = (signed_value(a, bytes) >= signed_value(b, bytes)) ? a : b;
      ATOMIC_SMIN: result = (signed_value(a, bytes) <= signed_value(b, bytes)) ? a : b;
      ATOMIC_UMAX: result = (a >= b) ? a : b;
      default:     result = (a <= b) ? a : b;
    endcase
    return result & mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Whole-line result of one atomic
  // ---------------------------------------------------------------------------

  // The operand line holds the requester's write data at its byte offsets.
  function automatic line_t atomic_result(req_opcode_e opcode, req_size_e size, logic [5:0] offset,
                                          line_t old_line, line_t operand_line);
    window_t inbound;
    window_t swap;
    line_t   result;
    value_t  old;
    value_t  operand;
    logic    equal;
    inbound = inbound_window(opcode, size, offset);
    result  = old_line;
    case (atomic_kind(opcode))
      ATOMIC_KIND_COMPARE: begin
        swap  = swap_window(size, offset);
        equal = 1'b1;
        for (int b = 0; b < int'(inbound.count); b++)
        if (old_line[8*(int'(inbound.first)+b)+:8] != operand_line[8*(int'(inbound.first)+b)+:8])
          equal = 1'b0;
        if (equal)
          result = copy_bytes(old_line, operand_line, int'(inbound.first), int'(swap.first),
                              int'(swap.count));
      end
      ATOMIC_KIND_SWAP: begin
        result = copy_bytes(old_line, operand_line, int'(inbound.first), int'(inbound.first),
                            int'(inbound.count));
      end
      default: begin
        old     = get_value(old_line, int'(inbound.first), int'(inbound.count));
        operand = get_value(operand_line, int'(inbound.first), int'(inbound.count));
        result  = put_value(old_line, int'(inbound.first), int'(inbound.count),
                            atomic_alu(atomic_op(opcode), old, operand, int'(inbound.count)));
      end
    endcase
    return result;
  endfunction

  // Whether an AtomicCompare swaps, for tests that aim at either outcome
  function automatic logic compare_matches(req_size_e size, logic [5:0] offset, line_t old_line,
                                           line_t operand_line);
    window_t inbound;
    inbound = inbound_window(REQ_ATOMIC_COMPARE, size, offset);
    for (int b = 0; b < int'(inbound.count); b++)
    if (old_line[8*(int'(inbound.first)+b)+:8] != operand_line[8*(int'(inbound.first)+b)+:8])
      return 1'b0;
    return 1'b1;
  endfunction

  // Operand line for an AtomicCompare from a compare and a swap value
  function automatic line_t compare_operand(req_size_e size, logic [5:0] offset,
                                            logic [127:0] compare, logic [127:0] swap);
    window_t inbound;
    window_t swap_half;
    line_t   line;
    inbound   = inbound_window(REQ_ATOMIC_COMPARE, size, offset);
    swap_half = swap_window(size, offset);
    line      = '0;
    for (int b = 0; b < int'(inbound.count); b++) begin
      line[8*(int'(inbound.first)+b)+:8]   = compare[8*b+:8];
      line[8*(int'(swap_half.first)+b)+:8] = swap[8*b+:8];
    end
    return line;
  endfunction

  // Operand line from operand bytes listed from the least significant end,
  // with the compare value first for AtomicCompare
  function automatic line_t operand_line(req_opcode_e opcode, req_size_e size, logic [5:0] offset,
                                         logic [8*MAX_COMPARE_BYTES-1:0] operand);
    window_t inbound;
    int      half;
    if (opcode == REQ_ATOMIC_COMPARE) begin
      half = size_bytes(size) / 2;
      return compare_operand(size, offset, 128'(operand), 128'(operand >> (8 * half)));
    end
    inbound = inbound_window(opcode, size, offset);
    return put_value('0, int'(inbound.first), int'(inbound.count), value_t'(operand));
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Returns an empty string when the old value returned in CompData is right.
  function automatic string check_old_value(req_opcode_e opcode, req_size_e size,
                                            logic [5:0] offset, line_t old_line, line_t data,
                                            line_be_t be);
    window_t inbound;
    inbound = inbound_window(opcode, size, offset);
    for (int b = 0; b < int'(inbound.count); b++) begin
      int n;
      n = int'(inbound.first) + b;
      if (!be[n]) return $sformatf("byte %0d of the inbound window not enabled", n);
      if (data[8*n+:8] != old_line[8*n+:8])
        return $sformatf("byte %0d is %h, old value %h", n, data[8*n+:8], old_line[8*n+:8]);
    end
    return "";
  endfunction

  function automatic logic atomic_returns_data(req_opcode_e opcode);
    return atomic_kind(opcode) != ATOMIC_KIND_STORE;
  endfunction

  // ---------------------------------------------------------------------------
  // Exclusives
  // ---------------------------------------------------------------------------

  // A snoopable exclusive store passes when the SF lists the requester at its
  // pass.
  function automatic logic snoopable_store_passes(presence_t listed, int requester);
    return listed[requester];
  endfunction

  // The monitor is kept as the cycle of each LPID's last exclusive load and,
  // per line, the writes that clear entries, so that an exclusive store is
  // judged by what the slice had serialized before its completion left,
  // whatever order the testbench sees the completions in. A load is placed
  // at its CompData and a write or store at its completion, both taken from
  // the slice's transmit ports. The slice holds the line from the pass to
  // these cycles, so they order a line's events as its passes do.
  typedef struct {
    bit         valid;
    line_addr_t addr;
    longint     since;
  } monitor_entry_t;

  typedef struct {
    longint at;
    lpid_t  writer;
    bit     own;
  } monitor_clear_t;

  monitor_entry_t monitor       [EXCL_LPIDS];
  monitor_clear_t monitor_clears[line_addr_t][$];
  int             lpid_count = EXCL_LPIDS;

  function automatic void monitor_reset();
    for (int l = 0; l < lpid_count; l++) monitor[l].valid = 1'b0;
    monitor_clears.delete();
  endfunction

  // ReadNoSnp with Excl
  function automatic void monitor_load(lpid_t lpid, line_addr_t addr, longint at);
    monitor[lpid].valid = 1'b1;
    monitor[lpid].addr  = addr;
    monitor[lpid].since = at;
  endfunction

  // A write clears the entries of every LPID but its writer's: immediate
  // and zero writes, cancelled or not, atomics, even those that write
  // nothing, and copy-back data passed dirty with a byte enabled.
  function automatic void monitor_write(line_addr_t addr, lpid_t writer, longint at);
    monitor_clear_t clear;
    clear.at     = at;
    clear.writer = writer;
    clear.own    = 1'b0;
    monitor_clears[addr].push_back(clear);
  endfunction

  // WriteNoSnpFull or WriteNoSnpPtl with Excl, completed at cycle at. A
  // passing store also clears its own entry, and a failing one clears
  // nothing.
  function automatic logic monitor_store(lpid_t lpid, line_addr_t addr, longint at);
    monitor_clear_t clear;
    logic           passes;
    passes = monitor[lpid].valid && monitor[lpid].addr == addr;
    if (passes && monitor_clears.exists(addr))
      foreach (monitor_clears[addr][i])
      if (monitor_clears[addr][i].at > monitor[lpid].since && monitor_clears[addr][i].at < at &&
          (monitor_clears[addr][i].own || monitor_clears[addr][i].writer != lpid))
        passes = 1'b0;
    if (passes) begin
      clear.at     = at;
      clear.writer = lpid;
      clear.own    = 1'b1;
      monitor_clears[addr].push_back(clear);
    end
    return passes;
  endfunction

  function automatic resp_err_e exclusive_resp(logic passes);
    return passes ? RESP_ERR_EXOK : RESP_ERR_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Zero writes and stash
  // ---------------------------------------------------------------------------

  function automatic logic is_zero_write(req_opcode_e opcode);
    return opcode inside {REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO};
  endfunction

  function automatic line_t zero_line();
    return '0;
  endfunction

  // A stash snoop goes only to a valid cluster other than the requester.
  function automatic logic stash_snoop_expected(req_opcode_e opcode, logic stash_valid,
                                                node_id_t stash_nid, node_id_t requester);
    if (!(opcode inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED,
                         REQ_WRITE_UNIQUE_FULL_STASH}))
      return 1'b0;
    return stash_valid && is_cluster(stash_nid) && stash_nid != requester;
  endfunction

  function automatic snp_opcode_e stash_snoop_opcode(req_opcode_e opcode);
    return (opcode == REQ_STASH_ONCE_SHARED) ? SNP_STASH_SHARED : SNP_STASH_UNIQUE;
  endfunction

  // ---------------------------------------------------------------------------
  // Combined writes, persist CMOs and allocation classes
  // ---------------------------------------------------------------------------

  function automatic logic is_persist_cmo(req_opcode_e opcode);
    return opcode inside {REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP};
  endfunction

  function automatic logic is_combined(req_opcode_e opcode);
    return opcode inside {[REQ_WRITE_NO_SNP_FULL_CLEAN_SH : REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP]};
  endfunction

  function automatic logic combined_persist(req_opcode_e opcode);
    return opcode inside {REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                          REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
                          REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};
  endfunction

  // Write flow that a combined request runs first (sections 4.5 and 4.8)
  function automatic req_opcode_e combined_write(req_opcode_e opcode);
    case (opcode)
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_NO_SNP_FULL;
      REQ_WRITE_NO_SNP_PTL_CLEAN_SH, REQ_WRITE_NO_SNP_PTL_CLEAN_INV,
      REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_NO_SNP_PTL;
      REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_UNIQUE_PTL;
      REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV,
      REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_BACK_FULL;
      REQ_WRITE_CLEAN_FULL_CLEAN_SH, REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP:
      return REQ_WRITE_CLEAN_FULL;
      default: return opcode;
    endcase
  endfunction

  // Allocation classes of the register map, -1 for requests that never
  // allocate
  localparam int ALLOC_READ = 0;
  localparam int ALLOC_READ_ONCE = 1;
  localparam int ALLOC_WRITE = 2;
  localparam int ALLOC_COPY_BACK = 3;
  localparam int ALLOC_WRITE_EVICT = 4;
  localparam int ALLOC_ATOMIC = 5;
  localparam int ALLOC_STASH = 6;
  localparam int ALLOC_CMO = 7;
  localparam logic [31:0] ALLOC_RESET = 32'h38;

  function automatic int alloc_class(req_opcode_e opcode);
    if (is_atomic(opcode)) return ALLOC_ATOMIC;
    if (combined_persist(opcode)) return -1;
    if (is_combined(opcode)) return ALLOC_CMO;
    case (opcode)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED, REQ_READ_UNIQUE,
      REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE:
      return ALLOC_READ;
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID, REQ_READ_ONCE_MAKE_INVALID:
      return ALLOC_READ_ONCE;
      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO:
      return ALLOC_WRITE;
      REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL: return ALLOC_COPY_BACK;
      REQ_WRITE_EVICT_FULL: return ALLOC_WRITE_EVICT;
      REQ_WRITE_UNIQUE_FULL_STASH: return ALLOC_STASH;
      default: return -1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Persistence
  // ---------------------------------------------------------------------------

  // Position in the line's order of the last version serialized before a
  // cycle. A persist CMO that arrives at that cycle must persist this
  // version or a later one.
  function automatic int last_ordered_before(line_addr_t addr, longint when);
    int position;
    touch_line(addr);
    position = 0;
    foreach (line_order[addr][k])
    if (versions[line_order[addr][k]].t_late < when) position = k;
    return position;
  endfunction

  // Position of the first version whose data left its writer at or after a
  // cycle, -1 when there is none. With one request open per line, this is
  // the version a combined write made.
  function automatic int first_sent_from(line_addr_t addr, longint when);
    touch_line(addr);
    foreach (line_order[addr][k])
    if (versions[line_order[addr][k]].t_early >= when) return k;
    return -1;
  endfunction

  // Position of the latest version holding this image, -1 when none does
  function automatic int version_holding(line_addr_t addr, line_t image);
    int position;
    touch_line(addr);
    position = -1;
    foreach (line_order[addr][k]) if (versions[line_order[addr][k]].data == image) position = k;
    return position;
  endfunction

endpackage
