// =============================================================================
// zt_psf_sgate.sv : stream gate schedule with admin and oper lists
// =============================================================================

module zt_psf_sgate
  import zt_pkg::*;
  import zt_psf_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The gates follow the ToD alone
    input timebus_t i_timebus,
    /* verilator lint_on UNUSEDSIGNAL */

    // Admin values and control
    input logic                  i_enable,
    input logic                  i_change,
    input logic [NUM_SGATES-1:0] i_admin_states,
    input logic [  SGCL_IDX_W:0] i_admin_len,
    input logic [INTERVAL_W-1:0] i_admin_cycle,
    input logic [     SEC_W-1:0] i_admin_base_sec,
    input logic [      NS_W-1:0] i_admin_base_ns,

    // Software access to both lists
    /* verilator lint_off UNUSEDSIGNAL */
    // One command record serves every table, so some fields are not used here
    input  tbl_cmd_t  i_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      i_cmd_oper,
    output tbl_done_t o_done,

    output logic [NUM_SGATES-1:0] o_gates,
    output logic                  o_pending,
    output logic                  o_change_pending,
    output logic                  o_running,
    output logic                  o_swap,
    output logic [  SGCL_IDX_W:0] o_oper_len,
    output logic [INTERVAL_W-1:0] o_oper_cycle,
    output logic                  o_init_done
);

  localparam int DIFF_W = 80;
  localparam int BIT_W = $clog2(DIFF_W);
  localparam int MIN_CYCLE = 1000;
  localparam int RAM_A = SGCL_IDX_W + 1;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } time_t;

  typedef enum logic [2:0] {
    CALC_IDLE = 3'd0,
    CALC_WAIT = 3'd1,
    CALC_SEC  = 3'd2,
    CALC_MUL  = 3'd3,
    CALC_SUM  = 3'd4,
    CALC_MOD  = 3'd5,
    CALC_END  = 3'd6
  } calc_e;

  // ===========================================================================
  // Time helpers
  // ===========================================================================

  // Adds less than 10^9 ns to a normalized time
  function automatic time_t add_ns(input time_t t, input logic [INTERVAL_W-1:0] d);
    logic  [NS_W:0] sum;
    time_t          result;
    sum = (NS_W + 1)'(t.ns) + (NS_W + 1)'(d);
    if (sum >= (NS_W + 1)'(NS_PER_SEC)) begin
      result.sec = t.sec + SEC_W'(1);
      result.ns  = NS_W'(sum - (NS_W + 1)'(NS_PER_SEC));
    end else begin
      result.sec = t.sec;
      result.ns  = NS_W'(sum);
    end
    return result;
  endfunction

  function automatic time_t earlier(input time_t a, input time_t b);
    return (a < b) ? a : b;
  endfunction

  time_t now;
  assign now = '{sec: i_timebus.tod.sec, ns: i_timebus.tod.ns};

  // ===========================================================================
  // Oper values
  // ===========================================================================

  // Bank of each oper entry, and admin entries written since the last swap
  logic        [SGCL_DEPTH-1:0] oper_bank_r;
  logic        [SGCL_DEPTH-1:0] admin_written_r;
  logic        [  SGCL_IDX_W:0] oper_len_r;
  logic        [INTERVAL_W-1:0] oper_cycle_r;
  time_t                        oper_base_r;
  sgcl_entry_t                  oper_first_r;

  // Pending change
  logic                         pend_r;
  logic                         resync_r;
  logic                         hold_r;
  logic        [  SGCL_IDX_W:0] pend_len_r;
  logic        [INTERVAL_W-1:0] pend_cycle_r;
  time_t                        pend_base_r;
  sgcl_entry_t                  pend_first_r;
  logic                         pend_first_ok_r;
  time_t                        swap_r;

  // Running list
  logic                         running_r;
  logic        [NUM_SGATES-1:0] gates_r;
  logic        [SGCL_IDX_W-1:0] idx_r;
  time_t                        end_r;
  time_t                        cycle_end_r;
  sgcl_entry_t                  next_r;
  logic                         next_ok_r;
  logic                         next_req_r;
  logic                         swap_now;
  logic                         advance;
  logic                         wrap;
  sgcl_entry_t                  first;

  // ===========================================================================
  // Swap time calculation
  // ===========================================================================

  calc_e                        calc_r;
  time_t                        target_r;
  time_t                        base_r;
  logic        [INTERVAL_W-1:0] cycle_r;
  logic        [     SEC_W-1:0] sec_diff_r;
  logic        [    DIFF_W-1:0] diff_r;
  logic        [  INTERVAL_W:0] rem_r;
  logic        [     BIT_W-1:0] bit_r;
  logic                         restart;
  logic                         tod_set_r;

  calc_e                        calc_nxt;
  time_t                        target_nxt;
  time_t                        base_nxt;
  logic        [INTERVAL_W-1:0] cycle_nxt;
  logic        [     SEC_W-1:0] sec_diff_nxt;
  logic        [    DIFF_W-1:0] diff_nxt;
  logic        [  INTERVAL_W:0] rem_nxt;
  logic        [     BIT_W-1:0] bit_nxt;
  time_t                        swap_nxt;
  logic        [INTERVAL_W+1:0] mod_shifted;
  logic        [  INTERVAL_W:0] mod_rem;

  assign restart = i_change || tod_set_r;

  // One step of the remainder by the cycle time
  assign mod_shifted = {rem_r, diff_r[DIFF_W-1]};
  assign mod_rem = (INTERVAL_W + 1)'((mod_shifted >= (INTERVAL_W + 2)'(cycle_r)) ?
                   mod_shifted - (INTERVAL_W + 2)'(cycle_r) : mod_shifted);

  // The steps are written as next values that default to a hold, because a
  // case in the clocked block leaves an x in the equivalence reference for
  // every register that a step does not set
  always_comb begin
    calc_nxt     = calc_r;
    target_nxt   = target_r;
    base_nxt     = base_r;
    cycle_nxt    = cycle_r;
    sec_diff_nxt = sec_diff_r;
    diff_nxt     = diff_r;
    rem_nxt      = rem_r;
    bit_nxt      = bit_r;
    swap_nxt     = swap_r;

    if (restart) begin
      calc_nxt = CALC_WAIT;
    end else begin
      case (calc_r)
        CALC_WAIT: begin
          target_nxt = add_ns(now, INTERVAL_W'(HORIZON_NS));
          base_nxt   = (pend_r && !resync_r) ? pend_base_r : oper_base_r;
          cycle_nxt  = (pend_r && !resync_r) ? pend_cycle_r : oper_cycle_r;
          calc_nxt   = CALC_SEC;
        end

        // The seconds are subtracted one cycle ahead of the product, because
        // the two in one cycle left almost no margin on the clock
        CALC_SEC: begin
          if (base_r >= target_r) begin
            swap_nxt = base_r;
            calc_nxt = CALC_IDLE;
          end else begin
            sec_diff_nxt = target_r.sec - base_r.sec;
            calc_nxt     = CALC_MUL;
          end
        end

        CALC_MUL: begin
          diff_nxt = DIFF_W'(sec_diff_r) * DIFF_W'(NS_PER_SEC);
          calc_nxt = CALC_SUM;
        end

        CALC_SUM: begin
          diff_nxt = diff_r + DIFF_W'(target_r.ns) - DIFF_W'(base_r.ns);
          rem_nxt  = '0;
          bit_nxt  = BIT_W'(DIFF_W - 1);
          calc_nxt = CALC_MOD;
        end

        CALC_MOD: begin
          rem_nxt  = mod_rem;
          diff_nxt = diff_r << 1;
          bit_nxt  = bit_r - BIT_W'(1);
          if (bit_r == '0) begin
            calc_nxt = CALC_END;
          end
        end

        CALC_END: begin
          swap_nxt = (rem_r == '0) ? target_r : add_ns(target_r, cycle_r - INTERVAL_W'(rem_r));
          calc_nxt = CALC_IDLE;
        end

        default: calc_nxt = CALC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_r     <= CALC_IDLE;
      target_r   <= '0;
      base_r     <= '0;
      cycle_r    <= '0;
      sec_diff_r <= '0;
      diff_r     <= '0;
      rem_r      <= '0;
      bit_r      <= '0;
      swap_r     <= '0;
      tod_set_r  <= 1'b0;
    end else begin
      calc_r     <= calc_nxt;
      target_r   <= target_nxt;
      base_r     <= base_nxt;
      cycle_r    <= cycle_nxt;
      sec_diff_r <= sec_diff_nxt;
      diff_r     <= diff_nxt;
      rem_r      <= rem_nxt;
      bit_r      <= bit_nxt;
      swap_r     <= swap_nxt;
      tod_set_r  <= i_timebus.tod_set && (pend_r || running_r);
    end
  end

  // ===========================================================================
  // List RAM, both banks
  // ===========================================================================

  logic                                 init_r;
  logic        [       RAM_A-1:0]       init_idx_r;
  logic                                 ram_en;
  logic                                 ram_we;
  logic        [       RAM_A-1:0]       ram_addr;
  sgcl_entry_t                          ram_wdata;
  logic        [SGCL_ENTRY_W-1:0]       ram_rdata;

  // Engine reads first, then software
  logic                                 first_req;
  logic                                 rd_first_r;
  logic                                 rd_next_r;
  logic                                 rd_cmd_r;
  logic                                 cmd_pend_r;
  logic                                 cmd_write_r;
  logic        [  SGCL_IDX_W-1:0]       cmd_index_r;
  logic        [             1:0][31:0] cmd_data_r;
  logic                                 cmd_oper_r;
  logic                                 cmd_take;
  logic        [  SGCL_IDX_W-1:0]       next_idx;
  logic                                 cmd_bank;

  assign first_req = pend_r && !pend_first_ok_r && !rd_first_r && !resync_r;
  assign next_idx  = idx_r + SGCL_IDX_W'(1);

  // An admin write goes to the bank that the oper entry does not use
  always_comb begin
    if (cmd_oper_r) begin
      cmd_bank = oper_bank_r[cmd_index_r];
    end else if (cmd_write_r) begin
      cmd_bank = !oper_bank_r[cmd_index_r];
    end else begin
      cmd_bank = oper_bank_r[cmd_index_r] ^ admin_written_r[cmd_index_r];
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    cmd_take  = 1'b0;
    if (init_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_idx_r;
    end else if (first_req) begin
      ram_en   = 1'b1;
      ram_addr = {oper_bank_r[0] ^ admin_written_r[0], SGCL_IDX_W'(0)};
    end else if (next_req_r) begin
      ram_en   = 1'b1;
      ram_addr = {oper_bank_r[next_idx], next_idx};
    end else if (cmd_pend_r) begin
      ram_en    = 1'b1;
      ram_we    = cmd_write_r;
      ram_addr  = {cmd_bank, cmd_index_r};
      ram_wdata = '{gates: cmd_data_r[0], interval: cmd_data_r[1][INTERVAL_W-1:0]};
      cmd_take  = 1'b1;
    end
  end

  zt_ram_sp #(
      .DEPTH(2 * SGCL_DEPTH),
      .WIDTH(SGCL_ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  tbl_done_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r      <= 1'b1;
      init_idx_r  <= '0;
      rd_first_r  <= 1'b0;
      rd_next_r   <= 1'b0;
      rd_cmd_r    <= 1'b0;
      cmd_pend_r  <= 1'b0;
      cmd_write_r <= 1'b0;
      cmd_index_r <= '0;
      cmd_data_r  <= '0;
      cmd_oper_r  <= 1'b0;
      done_r      <= '0;
    end else begin
      if (init_r) begin
        init_idx_r <= init_idx_r + RAM_A'(1);
        if (init_idx_r == RAM_A'(2 * SGCL_DEPTH - 1)) begin
          init_r <= 1'b0;
        end
      end
      rd_first_r <= !init_r && first_req;
      // A read issued in the cycle of a swap fetched an entry of the list
      // being left, so its data is dropped and the new list reads again
      rd_next_r <= !init_r && !first_req && next_req_r && !swap_now;
      rd_cmd_r <= cmd_take && !cmd_write_r;

      done_r <= '0;
      if (i_cmd.valid) begin
        cmd_pend_r  <= 1'b1;
        cmd_write_r <= i_cmd.write;
        cmd_index_r <= i_cmd.index[SGCL_IDX_W-1:0];
        cmd_data_r  <= i_cmd.data[1:0];
        cmd_oper_r  <= i_cmd_oper;
      end else if (cmd_take) begin
        cmd_pend_r <= 1'b0;
        if (cmd_write_r) begin
          done_r.done <= 1'b1;
          done_r.data[1:0] <= cmd_data_r;
        end
      end
      if (rd_cmd_r) begin
        done_r.done    <= 1'b1;
        done_r.data[0] <= ram_rdata[SGCL_ENTRY_W-1-:32];
        done_r.data[1] <= 32'(ram_rdata[INTERVAL_W-1:0]);
      end
    end
  end

  assign o_done = done_r;

  // ===========================================================================
  // Schedule
  // ===========================================================================

  assign swap_now = pend_r && (calc_r == CALC_IDLE) && !restart && !i_timebus.tod_set &&
                    (resync_r || pend_first_ok_r) && (now >= swap_r);
  // The jump of a ToD set must not walk the list before the hold takes over.
  // A swap in the same cycle goes first in the list block below.
  assign advance = running_r && !hold_r && !i_timebus.tod_set && !tod_set_r && (now >= end_r);
  assign wrap = (end_r == cycle_end_r);
  assign first = resync_r ? oper_first_r : pend_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_len_r      <= '0;
      oper_cycle_r    <= '0;
      oper_base_r     <= '0;
      oper_first_r    <= '0;
      pend_r          <= 1'b0;
      resync_r        <= 1'b0;
      hold_r          <= 1'b0;
      pend_len_r      <= '0;
      pend_cycle_r    <= '0;
      pend_base_r     <= '0;
      pend_first_r    <= '0;
      pend_first_ok_r <= 1'b0;
      running_r       <= 1'b0;
      gates_r         <= '1;
      idx_r           <= '0;
      end_r           <= '0;
      cycle_end_r     <= '0;
      next_r          <= '0;
      next_ok_r       <= 1'b0;
      next_req_r      <= 1'b0;
    end else begin
      // Change request
      if (i_change) begin
        pend_r <= 1'b1;
        resync_r <= 1'b0;
        pend_len_r      <= (i_admin_len == '0) ? (SGCL_IDX_W + 1)'(1) :
                           (i_admin_len > (SGCL_IDX_W + 1)'(SGCL_DEPTH)) ?
                           (SGCL_IDX_W + 1)'(SGCL_DEPTH) : i_admin_len;
        pend_cycle_r    <= (i_admin_cycle < INTERVAL_W'(MIN_CYCLE)) ? INTERVAL_W'(MIN_CYCLE) :
                           i_admin_cycle;
        pend_base_r <= '{sec: i_admin_base_sec, ns: i_admin_base_ns};
        pend_first_ok_r <= 1'b0;
      end else if (tod_set_r) begin
        // Hold the gates until the list restarts on the new time
        hold_r <= running_r;
        if (!pend_r) begin
          pend_r   <= 1'b1;
          resync_r <= 1'b1;
        end
      end
      if (rd_first_r) begin
        pend_first_r    <= sgcl_entry_t'(ram_rdata);
        pend_first_ok_r <= 1'b1;
      end

      // Next entry of the running list
      if (rd_next_r) begin
        next_r    <= sgcl_entry_t'(ram_rdata);
        next_ok_r <= 1'b1;
      end
      if (!init_r && !first_req && next_req_r) begin
        next_req_r <= 1'b0;
      end

      if (swap_now) begin
        pend_r    <= 1'b0;
        resync_r  <= 1'b0;
        hold_r    <= 1'b0;
        running_r <= 1'b1;
        if (!resync_r) begin
          oper_len_r   <= pend_len_r;
          oper_cycle_r <= pend_cycle_r;
          oper_base_r  <= pend_base_r;
          oper_first_r <= pend_first_r;
        end
        gates_r <= first.gates;
        idx_r <= '0;
        cycle_end_r <= add_ns(swap_r, resync_r ? oper_cycle_r : pend_cycle_r);
        end_r <= ((resync_r ? oper_len_r : pend_len_r) == (SGCL_IDX_W + 1)'(1)) ? add_ns(
            swap_r, resync_r ? oper_cycle_r : pend_cycle_r
        ) : earlier(
            add_ns(swap_r, first.interval), add_ns(swap_r, resync_r ? oper_cycle_r : pend_cycle_r)
        );
        next_ok_r <= 1'b0;
        next_req_r <= ((resync_r ? oper_len_r : pend_len_r) != (SGCL_IDX_W + 1)'(1));
      end else if (advance) begin
        if (wrap) begin
          // New cycle from entry 0
          gates_r <= oper_first_r.gates;
          idx_r <= '0;
          cycle_end_r <= add_ns(cycle_end_r, oper_cycle_r);
          end_r <= (oper_len_r == (SGCL_IDX_W + 1)'(1)) ? add_ns(
              cycle_end_r, oper_cycle_r
          ) : earlier(
              add_ns(cycle_end_r, oper_first_r.interval), add_ns(cycle_end_r, oper_cycle_r)
          );
          next_ok_r <= 1'b0;
          next_req_r <= (oper_len_r != (SGCL_IDX_W + 1)'(1));
        end else if (next_ok_r) begin
          gates_r <= next_r.gates;
          idx_r <= next_idx;
          end_r <= ((next_idx + SGCL_IDX_W'(1)) == SGCL_IDX_W'(oper_len_r)) ? cycle_end_r : earlier(
              add_ns(end_r, next_r.interval), cycle_end_r
          );
          next_ok_r <= 1'b0;
          next_req_r <= ((next_idx + SGCL_IDX_W'(1)) != SGCL_IDX_W'(oper_len_r));
        end
      end

      // Disabled: the admin states and no list
      if (!i_enable) begin
        running_r <= 1'b0;
        pend_r    <= 1'b0;
        resync_r  <= 1'b0;
        hold_r    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Bank of each entry
  // ===========================================================================

  // At a swap every admin entry written since the previous swap moves to the
  // oper list by its bank bit alone, and the admin entries left unwritten share
  // their bank with the oper list. The admin list therefore reads back as
  // written, with no copy of the schedule.
  logic [SGCL_DEPTH-1:0] admin_write;

  always_comb begin
    admin_write = '0;
    if (cmd_take && cmd_write_r && !cmd_oper_r) begin
      admin_write[cmd_index_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oper_bank_r     <= '0;
      admin_written_r <= '0;
    end else if (swap_now && !resync_r) begin
      oper_bank_r     <= oper_bank_r ^ admin_written_r;
      admin_written_r <= admin_write & ~admin_written_r;
    end else begin
      admin_written_r <= admin_written_r | admin_write;
    end
  end

  always_comb begin
    o_gates = running_r ? gates_r : i_admin_states;
  end

  assign o_pending        = pend_r;
  assign o_change_pending = pend_r && !resync_r;
  assign o_running        = running_r;
  assign o_swap           = swap_now && !resync_r;
  assign o_oper_len       = oper_len_r;
  assign o_oper_cycle     = oper_cycle_r;
  assign o_init_done      = !init_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid |-> !cmd_pend_r);

  a_calc_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (calc_r == CALC_WAIT) |-> ##[1:90] (calc_r == CALC_IDLE) || restart);

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r |-> (end_r.ns < NS_W'(NS_PER_SEC)) && (end_r <= cycle_end_r));
`endif

endmodule
