// =============================================================================
// zt_gcl_sched.sv : control lists, swap and gate state of one port
// =============================================================================

module zt_gcl_sched
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Time
  input gtime_t i_now,
  input gtime_t i_limit,
  input logic   i_tod_set,

  // Register block
  input  sched_t        i_admin,
  input  logic          i_change,
  // The port field is decoded by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  input  list_req_t     i_list_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic          o_list_ack,
  output entry_t        o_list_rdata,
  output sched_status_t o_status,
  output logic          o_swap,

  // Selection
  output logic [NUM_TC-1:0]             o_gates,
  output logic [NUM_TC-1:0][OPEN_W-1:0] o_open_left,
  output logic                          o_busy
);

  // ===========================================================================
  // Engine state
  // ===========================================================================

  typedef enum logic [2:0] {
    MODE_RUN,
    MODE_LEAD,
    MODE_BOUND,
    MODE_CHECK,
    MODE_SWAP,
    MODE_RESTART,
    MODE_RECOVER
  } mode_e;

  mode_e               mode_r;
  mode_e               mode_nxt;
  logic                busy_r;
  logic                busy_nxt;

  // Oper list
  logic                oper_valid_r;
  logic                oper_valid_nxt;
  logic                oper_bank_r;
  logic                oper_bank_nxt;
  sched_t              oper_r;
  sched_t              oper_nxt;

  // Pending change
  logic                pending_r;
  logic                pending_nxt;
  logic                change_todo_r;
  logic                change_todo_nxt;
  logic                change_known_r;
  logic                change_known_nxt;
  logic                change_fetched_r;
  logic                change_fetched_nxt;
  sched_t              change_sched_r;
  sched_t              change_sched_nxt;
  gtime_t              change_r;
  gtime_t              change_nxt;
  gtime_t              bound_r;
  gtime_t              bound_nxt;

  // Fetcher
  logic                fetch_bank_r;
  logic                fetch_bank_nxt;
  logic                fetch_open_r;
  logic                fetch_open_nxt;
  logic   [ IVL_W-1:0] fetch_cycle_r;
  logic   [ IVL_W-1:0] fetch_cycle_nxt;
  logic   [LIST_W-1:0] fetch_len_r;
  logic   [LIST_W-1:0] fetch_len_nxt;
  logic   [       7:0] fetch_idx_r;
  logic   [       7:0] fetch_idx_nxt;
  gtime_t              fetch_time_r;
  gtime_t              fetch_time_nxt;
  gtime_t              cycle_end_r;
  gtime_t              cycle_end_nxt;
  logic   [NUM_TC-1:0] last_gates_r;
  logic   [NUM_TC-1:0] last_gates_nxt;

  // Entry read in flight
  logic                read_valid_r;
  logic                read_valid_nxt;
  logic                read_bank_r;
  logic                read_bank_nxt;
  logic   [       7:0] read_idx_r;
  logic   [       7:0] read_idx_nxt;
  logic                read_have;
  logic                read_issue;

  // Registered entry, one read ahead of the step
  logic                ent_valid_r;
  logic                ent_valid_nxt;
  logic                ent_bank_r;
  logic   [       7:0] ent_idx_r;
  entry_t              ent_r;
  logic                ent_keep;
  logic                ent_load;
  logic                want_bank;
  logic   [       7:0] want_idx;

  // Window, slot 0 is the present entry
  slot_t  [   WIN-1:0] slot_r;
  slot_t  [   WIN-1:0] slot_nxt;
  logic   [ WIN_W-1:0] count_r;
  logic   [ WIN_W-1:0] count_nxt;

  // ===========================================================================
  // List RAM
  // ===========================================================================

  logic                ram_en;
  logic                ram_we;
  logic   [LIST_W-1:0] ram_addr;
  entry_t              ram_wdata;
  entry_t              ram_rdata;
  logic                list_bank;

  assign list_bank = i_list_req.oper ? oper_bank_r : !oper_bank_r;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {read_bank_nxt, read_idx_nxt};
    ram_wdata = i_list_req.data;
    if (i_list_req.valid) begin
      ram_en   = 1'b1;
      ram_we   = i_list_req.write;
      ram_addr = {list_bank, i_list_req.index};
    end else if (read_issue) begin
      ram_en = 1'b1;
    end
  end

  zt_ram_sp #(
    .DEPTH(2 * GCL_DEPTH),
    .WIDTH(ENTRY_W)
  ) u_list (
    .i_clk  (i_clk),
    .i_en   (ram_en),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wdata),
    .i_wmask({ENTRY_W{1'b1}}),
    .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_list_ack <= 1'b0;
    end else begin
      o_list_ack <= i_list_req.valid && !i_list_req.write;
    end
  end

  assign o_list_rdata = ram_rdata;

  // ===========================================================================
  // Calculator
  // ===========================================================================

  logic               calc_start;
  logic               calc_abort;
  gtime_t             calc_base;
  logic   [IVL_W-1:0] calc_cycle;
  gtime_t             calc_bound;
  logic               calc_done;
  gtime_t             calc_result;

  zt_gcl_calc u_calc (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_start (calc_start),
    .i_abort (calc_abort),
    .i_base  (calc_base),
    .i_cycle (calc_cycle),
    .i_bound (calc_bound),
    .o_done  (calc_done),
    .o_result(calc_result)
  );

  // ===========================================================================
  // Gate edge
  // ===========================================================================

  logic              pop;
  logic [NUM_TC-1:0] gates;

  always_comb begin
    pop   = (count_r != '0) && time_ge(i_now, slot_r[0].finish);
    gates = '0;
    if (count_r != '0 && !pop) begin
      gates = slot_r[0].gates;
    end else if (pop && count_r > WIN_W'(1) && !time_ge(i_now, slot_r[1].finish)) begin
      gates = slot_r[1].gates;
    end
  end

  // ===========================================================================
  // Fetch step
  // ===========================================================================

  localparam int GAP_W = NS_W + 5;

  logic                    fetch_on;
  logic                    room;
  logic                    at_end;
  logic                    entry_ok;
  logic                    apply;
  logic                    step;
  entry_t                  entry;
  gtime_t                  entry_end;
  gtime_t                  finish;
  logic                    last;
  logic                    passed;
  logic                    empty;
  logic                    push;
  slot_t                   push_slot;
  gtime_t                  stretch_end;
  logic signed [SEC_W+1:0] gap_sec;
  logic signed [GAP_W-1:0] gap;
  logic                    ends_cycle;

  // Whether an entry ends the cycle is found from the time left in the cycle,
  // which needs only registers, instead of from the sum of time and interval
  always_comb begin
    gap_sec = $signed({cycle_end_r.sec[SEC_W], cycle_end_r.sec}) -
              $signed({fetch_time_r.sec[SEC_W], fetch_time_r.sec});
    gap     = $signed(GAP_W'(gap_sec[2:0]) * GAP_W'(NS_PER_SEC)) +
              $signed(GAP_W'(cycle_end_r.ns)) - $signed(GAP_W'(fetch_time_r.ns));
    if (gap_sec < 0) begin
      ends_cycle = 1'b1;
    end else if (gap_sec > 5) begin
      ends_cycle = 1'b0;
    end else begin
      ends_cycle = gap <= $signed(GAP_W'(entry.interval));
    end
  end

  always_comb begin
    fetch_on = (mode_r != MODE_RESTART) && (mode_r != MODE_RECOVER);
    room = (count_r < WIN_W'(WIN)) || pop;
    at_end = time_ge(fetch_time_r, cycle_end_r);
    entry_ok = fetch_open_r ||
               (ent_valid_r && ent_idx_r == fetch_idx_r && ent_bank_r == fetch_bank_r);
    step = fetch_on && !apply && room && time_ge(i_limit, fetch_time_r);
    entry = fetch_open_r ? entry_t'({{NUM_TC{1'b1}}, OPEN_IVL}) : ent_r;
    entry_end = time_add(fetch_time_r, entry.interval);
    last = (fetch_idx_r == 8'(fetch_len_r - 1'b1)) || ends_cycle;
    finish = last ? cycle_end_r : entry_end;

    // Entry over, or of no length, taken for both ends
    passed = last ? time_ge(i_now, cycle_end_r) : time_ge(i_now, entry_end);
    empty  = last ? at_end : (entry.interval == '0);

    stretch_end = time_add(cycle_end_r, change_sched_r.ext);
  end

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic   restart_now;
  gtime_t restart_start;
  gtime_t restart_end;

  assign calc_bound = (mode_r == MODE_RESTART) ? i_now : bound_r;

  // The present cycle starts at the result if that is the present time, else
  // one cycle before it, so its end needs no second sum
  assign restart_now   = (calc_result == bound_r);
  assign restart_start = restart_now ? calc_result : time_sub(calc_result, oper_r.cycle);
  assign restart_end   = restart_now ? time_add(calc_result, oper_r.cycle) : calc_result;

  always_comb begin
    mode_nxt           = mode_r;
    busy_nxt           = busy_r;
    oper_valid_nxt     = oper_valid_r;
    oper_bank_nxt      = oper_bank_r;
    oper_nxt           = oper_r;
    pending_nxt        = pending_r;
    change_todo_nxt    = change_todo_r;
    change_known_nxt   = change_known_r;
    change_fetched_nxt = change_fetched_r;
    change_sched_nxt   = change_sched_r;
    change_nxt         = change_r;
    bound_nxt          = bound_r;
    fetch_bank_nxt     = fetch_bank_r;
    fetch_open_nxt     = fetch_open_r;
    fetch_cycle_nxt    = fetch_cycle_r;
    fetch_len_nxt      = fetch_len_r;
    fetch_idx_nxt      = fetch_idx_r;
    fetch_time_nxt     = fetch_time_r;
    cycle_end_nxt      = cycle_end_r;
    last_gates_nxt     = last_gates_r;
    calc_start         = 1'b0;
    calc_abort         = 1'b0;
    calc_base          = change_sched_r.base;
    calc_cycle         = change_sched_r.cycle;
    apply              = 1'b0;
    push               = 1'b0;
    push_slot          = '0;
    o_swap             = 1'b0;

    // Change request
    if (i_change) begin
      pending_nxt      = 1'b1;
      change_todo_nxt  = 1'b1;
      change_sched_nxt = i_admin;
    end

    // Change time
    case (mode_r)
      MODE_RUN: begin
        if (change_todo_r) begin
          mode_nxt = MODE_LEAD;
        end
      end

      MODE_LEAD: begin
        bound_nxt = time_add(i_now, IVL_W'(CHANGE_LEAD));
        mode_nxt  = MODE_BOUND;
      end

      MODE_BOUND: begin
        bound_nxt = time_add(bound_r, change_sched_r.ext);
        mode_nxt  = MODE_CHECK;
      end

      MODE_CHECK: begin
        if (time_ge(change_sched_r.base, bound_r)) begin
          change_nxt = change_sched_r.base;
          apply      = 1'b1;
          mode_nxt   = MODE_RUN;
        end else begin
          calc_start = 1'b1;
          mode_nxt   = MODE_SWAP;
        end
      end

      MODE_SWAP: begin
        if (calc_done) begin
          change_nxt = calc_result;
          apply      = 1'b1;
          mode_nxt   = MODE_RUN;
        end
      end

      // Present cycle from the oper base time
      MODE_RESTART: begin
        bound_nxt = i_now;
        if (oper_valid_r) begin
          calc_start = 1'b1;
          calc_base  = oper_r.base;
          calc_cycle = oper_r.cycle;
          mode_nxt   = MODE_RECOVER;
        end else begin
          fetch_time_nxt = i_now;
          cycle_end_nxt  = time_add(i_now, OPEN_IVL);
          mode_nxt       = MODE_RUN;
        end
      end

      MODE_RECOVER: begin
        calc_base  = oper_r.base;
        calc_cycle = oper_r.cycle;
        if (calc_done) begin
          fetch_time_nxt = restart_start;
          cycle_end_nxt  = restart_end;
          mode_nxt       = MODE_RUN;
        end
      end

      default: begin
        mode_nxt = MODE_RUN;
      end
    endcase

    if (apply) begin
      change_known_nxt = 1'b1;
      change_todo_nxt  = 1'b0;
      fetch_time_nxt   = time_min(fetch_time_r, change_nxt);
      cycle_end_nxt    = time_min(cycle_end_r, change_nxt);
    end

    // Fetch, a cycle start or one entry. Once the new list is fetched, its
    // cycles follow one another before the swap as after it.
    if (step && at_end) begin
      if (change_known_r && !change_fetched_r && time_ge(cycle_end_r, change_r)) begin
        fetch_bank_nxt     = !oper_bank_r;
        fetch_open_nxt     = 1'b0;
        fetch_cycle_nxt    = change_sched_r.cycle;
        fetch_len_nxt      = change_sched_r.len;
        fetch_idx_nxt      = '0;
        cycle_end_nxt      = time_add(change_r, change_sched_r.cycle);
        change_fetched_nxt = 1'b1;
      end else if (change_known_r && !change_fetched_r && time_ge(stretch_end, change_r)) begin
        push             = !time_ge(i_now, change_r);
        push_slot.gates  = last_gates_r;
        push_slot.finish = change_r;
        fetch_time_nxt   = change_r;
        cycle_end_nxt    = change_r;
      end else begin
        fetch_idx_nxt = '0;
        cycle_end_nxt = time_add(cycle_end_r, fetch_cycle_r);
        if (change_known_r && !change_fetched_r) begin
          cycle_end_nxt = time_min(cycle_end_nxt, change_r);
        end
      end
    end else if (step && entry_ok) begin
      push             = !passed && !empty;
      push_slot.gates  = entry.gates;
      push_slot.finish = finish;
      last_gates_nxt   = entry.gates;
      fetch_time_nxt   = finish;
      if (!last) begin
        fetch_idx_nxt = fetch_idx_r + 1'b1;
      end
    end

    // Swap at the change time
    if (change_fetched_r && time_ge(i_now, change_r)) begin
      o_swap             = 1'b1;
      oper_valid_nxt     = 1'b1;
      oper_bank_nxt      = !oper_bank_r;
      oper_nxt           = change_sched_r;
      pending_nxt        = 1'b0;
      change_known_nxt   = 1'b0;
      change_fetched_nxt = 1'b0;
    end

    // Recompute after a time set, the change again after that
    if (i_tod_set) begin
      mode_nxt           = MODE_RESTART;
      busy_nxt           = 1'b1;
      calc_abort         = 1'b1;
      calc_start         = 1'b0;
      push               = 1'b0;
      apply              = 1'b0;
      change_todo_nxt    = pending_r || i_change;
      change_known_nxt   = 1'b0;
      change_fetched_nxt = 1'b0;
      oper_valid_nxt     = oper_valid_r;
      oper_bank_nxt      = oper_bank_r;
      oper_nxt           = oper_r;
      pending_nxt        = pending_r || i_change;
      fetch_bank_nxt     = oper_bank_r;
      fetch_open_nxt     = !oper_valid_r;
      fetch_cycle_nxt    = oper_valid_r ? oper_r.cycle : OPEN_IVL;
      fetch_len_nxt      = oper_valid_r ? oper_r.len : LIST_W'(1);
      fetch_idx_nxt      = '0;
      o_swap             = 1'b0;
    end else if (busy_r && mode_r == MODE_RUN && !change_todo_r && count_r != '0 &&
                 (count_r == WIN_W'(WIN) || !time_ge(
            i_limit, fetch_time_r
        ))) begin
      busy_nxt = 1'b0;
    end
  end

  // ===========================================================================
  // Window and reads
  // ===========================================================================

  logic [WIN-1:0] keep;
  logic [WIN-1:0] past_change;

  always_comb begin
    slot_nxt  = slot_r;
    count_nxt = count_r;
    if (pop) begin
      for (int k = 0; k < WIN - 1; k++) begin
        slot_nxt[k] = slot_r[k+1];
      end
      count_nxt = count_r - 1'b1;
    end

    // Entries past the change time are cut or dropped. A step never meets an
    // apply, so the cut looks only at the window after the pop.
    keep = '0;
    for (int k = 0; k < WIN; k++) begin
      past_change[k] = time_ge(slot_nxt[k].finish, change_nxt);
    end
    if (apply) begin
      for (int k = 0; k < WIN; k++) begin
        keep[k] = (WIN_W'(k) < count_nxt) && ((k == 0) || (keep[(k+WIN-1)%WIN] &&
                                                           !past_change[(k+WIN-1)%WIN]));
        if (keep[k] && past_change[k]) begin
          slot_nxt[k].finish = change_nxt;
        end
      end
      count_nxt = '0;
      for (int k = 0; k < WIN; k++) begin
        if (keep[k]) begin
          count_nxt = WIN_W'(k + 1);
        end
      end
    end else if (push) begin
      slot_nxt[count_nxt[WIN_W-2:0]] = push_slot;
      count_nxt = count_nxt + 1'b1;
    end

    if (i_tod_set) begin
      count_nxt = '0;
    end

    // Entry wanted by the step of the next cycle, entry 0 after a last one
    want_bank = fetch_bank_nxt;
    want_idx  = fetch_idx_nxt;
    if (step && !at_end && entry_ok && last) begin
      want_idx = '0;
    end

    // A list write to the wanted entry drops it, because the register would
    // take the data from before the write
    ent_keep      = ent_valid_r && ent_bank_r == want_bank && ent_idx_r == want_idx;
    ent_load      = !ent_keep && read_valid_r && read_bank_r == want_bank && read_idx_r == want_idx;
    ent_valid_nxt = (ent_keep || ent_load) &&
                    !(i_list_req.valid && i_list_req.write &&
                      {list_bank, i_list_req.index} == {want_bank, want_idx});

    // Next read, the entry after the wanted one once that is held. The RAM
    // output holds the last read until a register access, so an entry is not
    // read again while the step waits.
    read_bank_nxt = want_bank;
    read_idx_nxt  = want_idx;
    if (ent_keep || ent_load) begin
      read_idx_nxt = (want_idx == 8'(fetch_len_nxt - 1'b1)) ? '0 : want_idx + 1'b1;
    end
    read_have      = read_valid_r && !i_list_req.valid && read_bank_r == read_bank_nxt &&
                     read_idx_r == read_idx_nxt;
    read_issue     = !read_have && !i_list_req.valid && !fetch_open_nxt && !i_tod_set;
    read_valid_nxt = read_have || read_issue;
  end

  // Entry data needs no reset, its valid flag guards it
  always_ff @(posedge i_clk) begin
    if (ent_load) begin
      ent_r <= ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r           <= MODE_RESTART;
      busy_r           <= 1'b1;
      oper_valid_r     <= 1'b0;
      oper_bank_r      <= 1'b0;
      oper_r           <= '0;
      pending_r        <= 1'b0;
      change_todo_r    <= 1'b0;
      change_known_r   <= 1'b0;
      change_fetched_r <= 1'b0;
      change_sched_r   <= '0;
      change_r         <= '0;
      bound_r          <= '0;
      fetch_bank_r     <= 1'b0;
      fetch_open_r     <= 1'b1;
      fetch_cycle_r    <= OPEN_IVL;
      fetch_len_r      <= LIST_W'(1);
      fetch_idx_r      <= '0;
      fetch_time_r     <= '0;
      cycle_end_r      <= '0;
      last_gates_r     <= '1;
      read_valid_r     <= 1'b0;
      read_bank_r      <= 1'b0;
      read_idx_r       <= '0;
      ent_valid_r      <= 1'b0;
      ent_bank_r       <= 1'b0;
      ent_idx_r        <= '0;
      slot_r           <= '0;
      count_r          <= '0;
    end else begin
      mode_r           <= mode_nxt;
      busy_r           <= busy_nxt;
      oper_valid_r     <= oper_valid_nxt;
      oper_bank_r      <= oper_bank_nxt;
      oper_r           <= oper_nxt;
      pending_r        <= pending_nxt;
      change_todo_r    <= change_todo_nxt;
      change_known_r   <= change_known_nxt;
      change_fetched_r <= change_fetched_nxt;
      change_sched_r   <= change_sched_nxt;
      change_r         <= change_nxt;
      bound_r          <= bound_nxt;
      fetch_bank_r     <= fetch_bank_nxt;
      fetch_open_r     <= fetch_open_nxt;
      fetch_cycle_r    <= fetch_cycle_nxt;
      fetch_len_r      <= fetch_len_nxt;
      fetch_idx_r      <= fetch_idx_nxt;
      fetch_time_r     <= fetch_time_nxt;
      cycle_end_r      <= cycle_end_nxt;
      last_gates_r     <= last_gates_nxt;
      read_valid_r     <= read_valid_nxt;
      read_bank_r      <= read_bank_nxt;
      read_idx_r       <= read_idx_nxt;
      ent_valid_r      <= ent_valid_nxt;
      ent_bank_r       <= want_bank;
      ent_idx_r        <= want_idx;
      slot_r           <= slot_nxt;
      count_r          <= count_nxt;
    end
  end

  // ===========================================================================
  // Open time per class
  // ===========================================================================

  zt_gcl_open u_open (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_now      (i_now),
    .i_slot     (slot_r),
    .i_count    (count_r),
    .i_pop      (pop),
    .o_open_left(o_open_left)
  );

  // The cycle of a time set shows the old window, so it is closed too
  assign o_gates = i_tod_set ? '0 : gates;
  assign o_busy  = busy_r || i_tod_set;

  always_comb begin
    o_status.pending      = pending_r;
    o_status.oper_valid   = oper_valid_r;
    o_status.busy         = busy_r;
    o_status.change_known = change_known_r;
    o_status.oper         = oper_r;
    o_status.change       = change_r;
    o_status.gates        = o_gates;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Slot ends rise through the window
  for (genvar k = 1; k < WIN; k++) begin : g_order
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (WIN_W'(k) < count_r) |-> !time_ge(
        slot_r[k-1].finish, slot_r[k].finish
    ));
  end

  // The window never overflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= WIN_W'(WIN));

  // A change is requested only when none is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_change |-> !pending_r);

  // No change time is set nearer than the horizon
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply && !i_tod_set |-> time_ge(
      change_nxt, i_limit
  ));

  // The cycle end test equals the one on the sum
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok |-> ends_cycle == time_ge(
      entry_end, cycle_end_r
  ));

  // The push tests equal those on the entry end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok |-> passed == time_ge(
      i_now, finish
  ) && empty == time_ge(
      fetch_time_r, finish
  ));

  // A step and a cut of the window never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !apply);

  // A list write to the registered entry drops it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      ram_en && ram_we
  ) && $past(
      ram_addr
  ) == {ent_bank_r, ent_idx_r} |-> !ent_valid_r);

  // The registered entry equals the list as last written
  entry_t                     shadow    [2*GCL_DEPTH];
  logic   [2*GCL_DEPTH-1:0]   shadow_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_set <= '0;
    end else if (ram_en && ram_we) begin
      shadow[ram_addr]     <= ram_wdata;
      shadow_set[ram_addr] <= 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ent_valid_r && shadow_set[{ent_bank_r, ent_idx_r}] |-> ent_r == shadow[{ent_bank_r, ent_idx_r}]);
`endif

endmodule
