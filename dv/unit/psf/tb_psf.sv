// =============================================================================
// tb_psf.sv : unit testbench of the stream filters, gates and meters
// =============================================================================

`timescale 1ns / 1ps

module tb_psf;

  import zt_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int LANES = NUM_BPORTS;
  localparam int IFG_CYCLES = 10;
  localparam int CHARGE_LAG = 4;
  localparam int REG_BOUND = 34;
  localparam int STALL_BOUND = 32;
  localparam longint WATCHDOG = 2_000_000;
  localparam int ONE_BYTE = 4096;

  // Register offsets
  localparam logic [11:0] R_STATUS = 12'h000;
  localparam logic [11:0] R_IRQ_STATUS = 12'h004;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h008;
  localparam logic [11:0] R_TBL_CMD = 12'h010;
  localparam logic [11:0] R_TBL_DATA = 12'h020;
  localparam logic [11:0] R_BLOCKED = 12'h040;
  localparam logic [11:0] R_MARK_RED = 12'h060;
  localparam logic [11:0] R_SG_IPV = 12'h080;
  localparam logic [11:0] R_SG_CTRL = 12'h100;
  localparam logic [11:0] R_SG_STATES = 12'h104;
  localparam logic [11:0] R_SG_LEN = 12'h108;
  localparam logic [11:0] R_SG_CYCLE = 12'h10C;
  localparam logic [11:0] R_SG_BASE_NS = 12'h110;
  localparam logic [11:0] R_SG_SEC_LO = 12'h114;
  localparam logic [11:0] R_SG_SEC_HI = 12'h118;
  localparam logic [11:0] R_SG_OPER = 12'h120;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #8 clk = ~clk;

  timebus_t              timebus;
  port_cfg_t [LANES-1:0] port_cfg;
  lkp_req_t  [LANES-1:0] lkp_req;
  lkp_rsp_t  [LANES-1:0] lkp_rsp;
  rx_beat_t  [LANES-1:0] rx_beat;
  dec_t                  dec_in;
  logic                  dec_in_ready;
  dec_t                  dec_out;
  logic                  dec_out_ready;
  logic      [LANES-1:0] sdu_err;
  reg_req_t              reg_req;
  reg_rsp_t              reg_rsp;
  logic                  irq;
  port_evt_t [LANES-1:0] evt;

  zt_psf u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_timebus  (timebus),
      .i_port_cfg (port_cfg),
      .i_lkp_req  (lkp_req),
      .i_lkp_rsp  (lkp_rsp),
      .i_rx_beat  (rx_beat),
      .i_dec      (dec_in),
      .o_dec_ready(dec_in_ready),
      .o_dec      (dec_out),
      .i_dec_ready(dec_out_ready),
      .o_sdu_err  (sdu_err),
      .i_reg_req  (reg_req),
      .o_reg_rsp  (reg_rsp),
      .o_irq      (irq),
      .o_evt      (evt)
  );

  assign port_cfg = '0;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint cycle;
  int     errors;
  int     checked_dec;
  int     checked_end;
  int     stalls;
  string  test_name;
  bit     trace = $test$plusargs("trace");

  function automatic void fail(string msg);
    errors++;
    $display("tb_psf: ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("tb_psf: FAIL %s (too many errors)", test_name);
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("tb_psf: FAIL %s (watchdog at cycle %0d)", test_name, cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Time of day, 16 ns per cycle
  // ===========================================================================

  longint tod_ns_total;
  bit     tod_set_req;
  longint tod_set_value;
  bit     tod_set_pulse;

  always @(posedge clk) begin
    if (tod_set_req) begin
      tod_ns_total <= tod_set_value;
      tod_set_req  <= 1'b0;
    end else begin
      tod_ns_total <= tod_ns_total + 16;
    end
  end

  always_comb begin
    timebus         = '0;
    timebus.tod.sec = SEC_W'(tod_ns_total / 1_000_000_000);
    timebus.tod.ns  = NS_W'(tod_ns_total % 1_000_000_000);
    timebus.tod_set = tod_set_pulse;
  end

  // tod_set is high in the first cycle with the new time
  always @(posedge clk) tod_set_pulse <= tod_set_req;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    bit enable;
    bit prio_any;
    int prio;
    int gate;
    int max_sdu;
    bit meter_en;
    int meter;
    bit block;
  } m_filter_t;

  typedef struct {
    longint cir;
    longint eir;
    longint cbs;
    longint ebs;
    bit     cf;
    bit     drop_yellow;
    bit     mark_red_en;
    longint c;
    longint e;
  } m_meter_t;

  typedef struct {
    longint at;
    int     meter;
    bit     yellow;
    int     len;
  } m_charge_t;

  m_filter_t        m_flt           [NUM_STREAMS];
  m_filter_t        m_flt_old       [NUM_STREAMS];
  bit               m_flt_busy      [NUM_STREAMS];
  m_meter_t         m_mtr           [        256];
  bit               m_mtr_used      [        256];
  bit               m_blocked       [NUM_STREAMS];
  bit               m_mark_red      [        256];
  bit        [31:0] m_gates;
  bit        [ 3:0] m_ipv           [ NUM_SGATES];
  m_charge_t        m_charges       [          $];
  int               m_cnt           [NUM_STREAMS] [6];
  int               m_evt_sgate     [      LANES];
  int               m_evt_meter     [      LANES];
  int               m_evt_sdu       [      LANES];
  int               seen_sgate      [      LANES];
  int               seen_meter      [      LANES];
  int               seen_sdu        [      LANES];
  bit               use_sched_gates;
  bit               sg_change_pending;

  function automatic void model_reset();
    for (int i = 0; i < NUM_STREAMS; i++) begin
      m_flt[i]      = '{default: 0};
      m_flt_old[i]  = '{default: 0};
      m_flt_busy[i] = 0;
      m_blocked[i]  = 0;
      for (int k = 0; k < 6; k++) m_cnt[i][k] = 0;
    end
    for (int i = 0; i < 256; i++) begin
      m_mtr[i]      = '{default: 0};
      m_mtr_used[i] = 0;
      m_mark_red[i] = 0;
    end
    for (int g = 0; g < NUM_SGATES; g++) m_ipv[g] = '0;
    m_gates = '1;
    m_charges.delete();
    use_sched_gates = 0;
  endfunction

  // One cycle of every meter in use, with the charges written in this cycle
  function automatic void model_tick(longint now);
    longint lc[256];
    longint le[256];
    for (int i = 0; i < m_charges.size(); i++) begin
      if (m_charges[i].at == now) begin
        if (m_charges[i].yellow) le[m_charges[i].meter] += longint'(m_charges[i].len) * ONE_BYTE;
        else lc[m_charges[i].meter] += longint'(m_charges[i].len) * ONE_BYTE;
      end
    end
    for (int i = m_charges.size() - 1; i >= 0; i--) begin
      if (m_charges[i].at <= now) m_charges.delete(i);
    end
    for (int m = 0; m < 256; m++) begin
      if (m_mtr_used[m]) begin
        longint s;
        longint o;
        longint cbs;
        longint ebs;
        cbs = m_mtr[m].cbs * ONE_BYTE;
        ebs = m_mtr[m].ebs * ONE_BYTE;
        s = m_mtr[m].c - lc[m] + m_mtr[m].cir;
        o = (m_mtr[m].cf && s > cbs) ? s - cbs : 0;
        m_mtr[m].c = (s > cbs) ? cbs : s;
        s = m_mtr[m].e - le[m] + m_mtr[m].eir + o;
        m_mtr[m].e = (s > ebs) ? ebs : s;
      end
    end
  endfunction

  // Expected outcome of one decision
  typedef struct {
    bit    match;
    drop_e drop;
    int    tc;
    bit    pass;
    bit    yellow;
    bit    set_block;
    bit    set_red;
    bit    red;
    bit    gate_open;
    bit    sdu_fail;
  } m_out_t;

  function automatic m_out_t model_decide(dec_t d, int len, m_filter_t f, bit [31:0] gates);
    m_out_t r;
    r    = '{drop: d.drop, tc: 0, default: 0};
    r.tc = int'(d.tc);
    if (!d.sh_valid || d.drop != DROP_NONE) return r;
    if (!f.enable || !(f.prio_any || f.prio == int'(d.tc))) return r;
    r.match = 1;
    if (m_blocked[d.sh] || (f.max_sdu != 0 && len > f.max_sdu)) begin
      r.drop      = DROP_SDU;
      r.sdu_fail  = 1;
      r.set_block = (f.max_sdu != 0 && len > f.max_sdu) && f.block;
      return r;
    end
    r.gate_open = gates[f.gate];
    if (!gates[f.gate]) begin
      r.drop = DROP_SGATE;
      return r;
    end
    if (f.meter_en) begin
      bit green;
      bit yel;
      green = m_mtr[f.meter].c >= ONE_BYTE;
      yel   = !green && m_mtr[f.meter].e >= ONE_BYTE;
      if (m_mark_red[f.meter] || (!green && !yel)) begin
        r.red     = 1;
        r.drop    = DROP_METER;
        r.set_red = m_mtr[f.meter].mark_red_en;
        return r;
      end
      r.yellow = yel;
      if (yel && m_mtr[f.meter].drop_yellow) begin
        r.drop = DROP_METER;
        return r;
      end
    end
    r.pass = 1;
    r.drop = DROP_NONE;
    if (m_ipv[f.gate][3]) r.tc = int'(m_ipv[f.gate][2:0]);
    return r;
  endfunction

  // ===========================================================================
  // Stimulus records
  // ===========================================================================

  typedef struct {
    int        lane;
    int        len;
    bit        lkp_none;
    bit        no_lookup;
    longint    eof_at;
    bit        sh_valid;
    int        sh;
    int        tc;
    drop_e     pre_drop;
    int        lkp_delay;
    int        dec_delay;
    int        gap;
    int        bytes;
    bit        ended;
    bit        decided;
    bit        passed;
    m_filter_t flt;
    bit        yellow;
  } frame_t;

  frame_t   frames         [int];
  int       next_serial;

  dec_t     dec_q          [    $];
  int       dec_sq         [    $];
  int       cur_frame      [LANES];
  int       cur_dec_serial;
  bit       dec_taken;

  // ===========================================================================
  // Drivers, all at the falling edge
  // ===========================================================================

  rx_beat_t drv_beat       [LANES];
  lkp_rsp_t drv_lkp        [LANES];
  lkp_req_t drv_req        [LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rx_beat[l] = drv_beat[l];
      lkp_req[l] = drv_req[l];
      lkp_rsp[l] = drv_lkp[l];
    end
  end

  // Parser lookups. A lane asks once its beat that completes byte 18 has
  // passed the parser's input register, with one lookup out at a time. A
  // request that finds the lane's lookup out waits for its answer and is
  // dropped if its frame ends first. The request reaches the filters two
  // cycles after that beat, and the answer comes lkp_delay cycles after it.
  bit     lk_out    [LANES];
  int     lk_want   [LANES];
  longint lk_eval   [LANES];
  bit     lk_req_nxt[LANES];
  int     lk_req_s  [LANES];

  // Lookups and decision requests wait in timed lists, served at the falling edge
  typedef struct {
    longint at;
    int     s;
  } event_t;

  event_t lkp_ev[$];
  event_t dec_ev[$];

  function automatic dec_t dec_of(int s);
    dec_t d;
    d          = '0;
    d.valid    = 1'b1;
    d.id       = CELL_W'(s);
    d.in_port  = PORT_W'(frames[s].lane);
    d.dest     = NUM_BPORTS'(1);
    d.tc       = TC_W'(frames[s].tc);
    d.drop     = frames[s].pre_drop;
    d.sh_valid = frames[s].sh_valid;
    d.sh       = SH_W'(frames[s].sh);
    d.tag      = 8'(s);
    return d;
  endfunction

  // The forwarding table answers one lookup a cycle, so a lookup that falls
  // due with others waits for the cycles after them
  always @(negedge clk) begin
    int pick;
    for (int l = 0; l < LANES; l++) begin
      drv_lkp[l]       = '0;
      drv_req[l]       = '0;
      drv_req[l].valid = lk_req_nxt[l];
      if (lk_req_nxt[l]) begin
        lkp_ev.push_back('{at: cycle + longint'(frames[lk_req_s[l]].lkp_delay), s: lk_req_s[l]});
      end
      lk_req_nxt[l] = 0;
    end
    pick = -1;
    for (int i = 0; i < lkp_ev.size(); i++) begin
      if (lkp_ev[i].at <= cycle && (pick < 0 || lkp_ev[i].at < lkp_ev[pick].at)) pick = i;
    end
    if (pick >= 0) begin
      int s;
      s                                = lkp_ev[pick].s;
      drv_lkp[frames[s].lane]          = '0;
      drv_lkp[frames[s].lane].valid    = 1'b1;
      drv_lkp[frames[s].lane].hit      = 1'b1;
      drv_lkp[frames[s].lane].sh_valid = frames[s].sh_valid && !frames[s].lkp_none;
      drv_lkp[frames[s].lane].sh       = SH_W'(frames[s].sh);
      lk_out[frames[s].lane]           = 0;
      lkp_ev.delete(pick);
    end
    for (int l = 0; l < LANES; l++) begin
      if (lk_want[l] >= 0 && lk_eval[l] <= cycle) begin
        if (!lk_out[l]) begin
          lk_out[l]     = 1;
          lk_req_nxt[l] = 1;
          lk_req_s[l]   = lk_want[l];
          lk_want[l]    = -1;
        end else if (frames[lk_want[l]].eof_at < cycle) begin
          lk_want[l] = -1;
        end
      end
    end
    for (int i = 0; i < dec_ev.size(); i++) begin
      if (dec_ev[i].at <= cycle) begin
        dec_q.push_back(dec_of(dec_ev[i].s));
        dec_sq.push_back(dec_ev[i].s);
      end
    end
    for (int i = dec_ev.size() - 1; i >= 0; i--) if (dec_ev[i].at <= cycle) dec_ev.delete(i);
  end

  int lane_busy[LANES];
  int lane_q[LANES][$];

  task automatic send_frame(int s);
    int l;
    int len;
    l   = frames[s].lane;
    len = frames[s].len;
    lane_busy[l]++;
    lane_q[l].push_back(s);
    for (int i = 0; i < len; i += 2) begin
      rx_beat_t b;
      b           = '0;
      b.valid     = 1'b1;
      b.sof       = (i == 0);
      b.eof       = (i + 2 >= len);
      b.hi_valid  = (i + 1 < len);
      b.data      = 16'(i);
      drv_beat[l] = b;
      if (b.eof) frames[s].eof_at = cycle;
      if (i == 16 && !b.eof && !frames[s].no_lookup) begin
        lk_want[l] = s;
        lk_eval[l] = cycle + 1;
      end
      if (len >= MIN_FRAME && ((i + 2 >= 64 && i < 64) || (b.eof && len <= 64))) begin
        dec_ev.push_back('{at: cycle + longint'(frames[s].dec_delay), s: s});
      end
      @(negedge clk);
    end
    drv_beat[l] = '0;
    repeat (frames[s].gap) @(negedge clk);
    lane_busy[l]--;
  endtask

  int dec_ready_pct;

  // Decision arbiter: oldest request first, held until taken
  always @(negedge clk) begin
    if (!rst_n) begin
      dec_in         <= '0;
      cur_dec_serial <= -1;
    end else begin
      if ((!dec_in.valid || dec_taken) && dec_q.size() != 0) begin
        dec_in         <= dec_q.pop_front();
        cur_dec_serial <= dec_sq.pop_front();
      end else if (dec_taken) begin
        dec_in <= '0;
      end
      dec_taken = 1'b0;
      dec_out_ready <= ($urandom_range(0, 99) < dec_ready_pct);
    end
  end

  // ===========================================================================
  // Monitor and checks, at the rising edge
  // ===========================================================================

  int stall_run;
  int stall_max;
  bit blk_now[NUM_STREAMS];
  bit red_now[256];

  // Frames of a lane that have ended and wait for their decisions
  int lane_ended[LANES];
  int lane_ended_max[LANES];
  int ended_meets;

  // Decision offered downstream and not taken in the cycle before
  dec_t offer_r;
  bit   offer_held;
  bit   first_offer;

  always @(posedge clk) begin
    if (!rst_n) offer_held = 0;
    if (rst_n) begin
      blk_now = '{default: 0};
      red_now = '{default: 0};

      // An offered decision is held, every field, until it is taken
      if (offer_held && (!dec_out.valid || (dec_out != offer_r))) begin
        fail($sformatf("offered decision changed before it was taken: drop %0d tc %0d, was %0d %0d",
                       dec_out.drop, dec_out.tc, offer_r.drop, offer_r.tc));
      end
      if (dec_out.valid && !dec_in.valid) fail("o_dec valid without a decision at the input");
      if (dec_in.valid && (dec_in_ready != (dec_out.valid && dec_out_ready)))
        fail("o_dec_ready is not the take");
      first_offer = dec_out.valid && !offer_held;
      offer_held  = dec_out.valid && !dec_out_ready;
      offer_r     = dec_out;

      // Decision
      if (dec_in.valid && !dec_in_ready && dec_out_ready) begin
        stalls++;
        stall_run++;
        if (stall_run > stall_max) stall_max = stall_run;
        if (stall_run > STALL_BOUND) fail("decision held past its bound");
      end else begin
        stall_run = 0;
      end
      // The outcome is formed at the first offer, and the take only ends it
      if (dec_in.valid && dec_in_ready) dec_taken = 1'b1;
      if (first_offer) begin
        int        s;
        m_out_t    r;
        m_out_t    r_old;
        m_filter_t used_f;
        bit        ok;
        int        len;
        s = cur_dec_serial;
        len = frames[s].bytes;
        r = model_decide(dec_in, len, m_flt[dec_in.sh], use_sched_gates ? sched_gates() : m_gates);
        ok = (dec_out.drop == r.drop) && (int'(dec_out.tc) == r.tc);
        // During a filter write either filter is allowed. When both give this
        // outcome, the filter that the slot holds decides what is counted and
        // which maximum SDU the frame's end is checked against.
        used_f = m_flt[dec_in.sh];
        if (m_flt_busy[dec_in.sh]) begin
          r_old = model_decide(dec_in, len, m_flt_old[dec_in.sh],
                               use_sched_gates ? sched_gates() : m_gates);
          if ((dec_out.drop == r_old.drop) && (int'(dec_out.tc) == r_old.tc) &&
              (!ok || (u_dut.match == r_old.match && u_dut.match != r.match) ||
               ((int'(u_dut.flt.max_sdu) == m_flt_old[dec_in.sh].max_sdu) &&
                (int'(u_dut.flt.max_sdu) != m_flt[dec_in.sh].max_sdu)))) begin
            r      = r_old;
            ok     = 1;
            used_f = m_flt_old[dec_in.sh];
          end
        end
        if (!ok) begin
          fail($sformatf(
               "frame %0d lane %0d sh %0d len %0d: drop %0d tc %0d, expected drop %0d tc %0d",
               s,
               frames[s].lane,
               dec_in.sh,
               len,
               dec_out.drop,
               dec_out.tc,
               r.drop,
               r.tc
               ));
        end
        begin
          dec_t a;
          dec_t b;
          a = dec_out;
          b = dec_in;
          a.drop = DROP_NONE;
          b.drop = DROP_NONE;
          a.tc = '0;
          b.tc = '0;
          if (a != b) fail("decision fields other than drop and tc changed");
        end
        checked_dec++;
        if (trace)
          $display(
              "tb_psf: %0d dec frame %0d lane %0d sh %0d bytes %0d drop %0d",
              cycle,
              s,
              frames[s].lane,
              dec_in.sh,
              len,
              dec_out.drop
          );
        if (frames[s].ended) begin
          lane_ended[frames[s].lane]--;
          if (rx_beat[frames[s].lane].valid && rx_beat[frames[s].lane].eof) ended_meets++;
        end
        frames[s].decided = 1;
        frames[s].passed  = r.pass;
        frames[s].flt     = used_f;
        frames[s].yellow  = r.yellow;
        if (r.match) begin
          m_cnt[dec_in.sh][0]++;
          if (r.sdu_fail) m_cnt[dec_in.sh][4]++;
          else if (r.gate_open) m_cnt[dec_in.sh][1]++;
          else m_cnt[dec_in.sh][2]++;
          // A frame dropped at the gate or the meter has passed a set maximum SDU
          if (!r.sdu_fail && !r.pass && used_f.max_sdu != 0) m_cnt[dec_in.sh][3]++;
          if (r.red) m_cnt[dec_in.sh][5]++;
          if (r.drop == DROP_SGATE) m_evt_sgate[frames[s].lane]++;
          if (r.drop == DROP_METER) m_evt_meter[frames[s].lane]++;
          if (r.drop == DROP_SDU) m_evt_sdu[frames[s].lane]++;
        end
        if (r.set_block) begin
          m_blocked[dec_in.sh] = 1;
          blk_now[dec_in.sh]   = 1;
        end
        if (r.set_red) begin
          m_mark_red[frames[s].flt.meter] = 1;
          red_now[frames[s].flt.meter]    = 1;
        end
        if (r.pass && frames[s].ended) begin
          if (used_f.max_sdu != 0) m_cnt[dec_in.sh][3]++;
          if (frames[s].flt.meter_en) begin
            m_charges.push_back('{at: cycle + CHARGE_LAG, meter: frames[s].flt.meter,
                                yellow: r.yellow, len: frames[s].len});
          end
        end
      end

      // Ends and bytes
      for (int l = 0; l < LANES; l++) begin
        bit exp_err;
        exp_err = 0;
        if (rx_beat[l].valid) begin
          int s;
          if (rx_beat[l].sof) cur_frame[l] = find_frame(l);
          s = cur_frame[l];
          frames[s].bytes += rx_beat[l].hi_valid ? 2 : 1;
          if (rx_beat[l].eof) begin
            frames[s].ended = 1;
            if (!frames[s].decided && frames[s].len >= MIN_FRAME) begin
              lane_ended[l]++;
              if (lane_ended[l] > lane_ended_max[l]) lane_ended_max[l] = lane_ended[l];
            end
            if (trace)
              $display("tb_psf: %0d end frame %0d lane %0d len %0d", cycle, s, l, frames[s].len);
            if (frames[s].decided && frames[s].passed) begin
              m_filter_t f;
              f = frames[s].flt;
              exp_err = (f.max_sdu != 0) && (frames[s].len > f.max_sdu);
              checked_end++;
              if (exp_err) begin
                m_cnt[frames[s].sh][4]++;
                m_evt_sdu[l]++;
                if (f.block) begin
                  m_blocked[frames[s].sh] = 1;
                  blk_now[frames[s].sh]   = 1;
                end
              end else if (f.max_sdu != 0) begin
                m_cnt[frames[s].sh][3]++;
              end
              if (f.meter_en) begin
                m_charges.push_back('{at: cycle + CHARGE_LAG, meter: f.meter,
                                    yellow: frames[s].yellow, len: frames[s].len});
              end
            end
          end
        end
        if (sdu_err[l] != exp_err) begin
          fail($sformatf("lane %0d: o_sdu_err %0d, expected %0d", l, sdu_err[l], exp_err));
        end
        seen_sgate[l] += evt[l].drop_sgate;
        seen_meter[l] += evt[l].drop_meter;
        seen_sdu[l] += evt[l].drop_sdu;
      end

      // Register writes that the model follows at once
      if (reg_req.valid && reg_req.write) begin
        // Admin writes are refused while a change is pending
        if (reg_req.addr == R_SG_STATES && !sg_change_pending) m_gates = reg_req.wdata;
        if (reg_req.addr >= R_SG_IPV && reg_req.addr < R_SG_IPV + 16) begin
          for (int j = 0; j < 8; j++) begin
            m_ipv[((reg_req.addr-R_SG_IPV)>>2)*8+j] = reg_req.wdata[4*j+:4];
          end
        end
        if (reg_req.addr >= R_BLOCKED && reg_req.addr < R_MARK_RED) begin
          for (int j = 0; j < 32; j++) begin
            // A block in the same cycle wins over the clear
            if (reg_req.wdata[j] && !blk_now[((reg_req.addr-R_BLOCKED)>>2)*32+j])
              m_blocked[((reg_req.addr-R_BLOCKED)>>2)*32+j] = 0;
          end
        end
        if (reg_req.addr >= R_MARK_RED && reg_req.addr < R_SG_IPV) begin
          for (int j = 0; j < 32; j++) begin
            if (reg_req.wdata[j] && !red_now[((reg_req.addr-R_MARK_RED)>>2)*32+j])
              m_mark_red[((reg_req.addr-R_MARK_RED)>>2)*32+j] = 0;
          end
        end
      end

      model_tick(cycle);
    end
  end

  function automatic int find_frame(int l);
    if (lane_q[l].size() == 0) begin
      fail($sformatf("lane %0d: start of an unknown frame", l));
      return 0;
    end
    return lane_q[l].pop_front();
  endfunction

  // ===========================================================================
  // Stream gate schedule model
  // ===========================================================================

  typedef struct {
    bit        valid;
    bit [31:0] gates[64];
    longint    ivl[64];
    int        len;
    longint    cycle_ns;
    longint    swap_at;
  } m_sched_t;

  m_sched_t sg_cur;
  m_sched_t sg_old;
  bit [31:0] sg_gates_d;

  function automatic bit [31:0] list_at(m_sched_t m, longint t);
    longint off;
    longint acc;
    off = (t - m.swap_at) % m.cycle_ns;
    acc = 0;
    for (int i = 0; i < m.len - 1; i++) begin
      acc += m.ivl[i];
      if (off < acc) return m.gates[i];
    end
    return m.gates[m.len-1];
  endfunction

  // State of the gates at a time: the newest list whose swap has passed
  function automatic bit [31:0] sched_at(longint t);
    if (sg_cur.valid && t >= sg_cur.swap_at) return list_at(sg_cur, t);
    if (sg_old.valid && t >= sg_old.swap_at) return list_at(sg_old, t);
    return m_gates;
  endfunction

  // A change is seen in the cycle after the ToD reaches it
  always @(posedge clk) begin
    if (sg_change_pending && sg_cur.valid && tod_ns_total >= sg_cur.swap_at) sg_change_pending <= 1'b0;
    sg_gates_d <= sched_at(tod_ns_total);
    if (trace && u_dut.u_sgate.swap_now)
      $display(
          "tb_psf: %0d dut swap at tod %0d swap_r %0d.%09d",
          cycle,
          tod_ns_total,
          u_dut.u_sgate.swap_r.sec,
          u_dut.u_sgate.swap_r.ns
      );
  end

  function automatic bit [31:0] sched_gates();
    return sg_gates_d;
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int waited;
    @(negedge clk);
    reg_req       = '0;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.strb  = 4'hF;
    @(negedge clk);
    reg_req = '0;
    waited  = 1;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      waited++;
      if (waited > REG_BOUND) begin
        fail($sformatf("register access to %03x not answered", addr));
        break;
      end
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    bit          err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err) fail($sformatf("write of %03x answered with an error", addr));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("read of %03x answered with an error", addr));
  endtask

  task automatic tbl_cmd(int table_id, int index, bit write, bit clear);
    reg_write(R_TBL_CMD,
              32'(index) | (32'(table_id) << 8) | (32'(write) << 12) | (32'(clear) << 13));
  endtask

  task automatic write_filter(int sh, m_filter_t f);
    logic [31:0] w0;
    w0 = 32'(f.enable) | (32'(f.prio_any) << 1) | (32'(f.prio) << 2) | (32'(f.gate) << 5) |
         (32'(f.meter_en) << 10) | (32'(f.meter) << 11) | (32'(f.block) << 19);
    reg_write(R_TBL_DATA + 0, w0);
    reg_write(R_TBL_DATA + 4, 32'(f.max_sdu));
    m_flt_old[sh]  = m_flt[sh];
    m_flt[sh]      = f;
    m_flt_busy[sh] = 1;
    tbl_cmd(0, sh, 1, 0);
    m_flt_busy[sh] = 0;
  endtask

  task automatic write_meter(int m, longint cir, longint eir, longint cbs, longint ebs, bit cf,
                             bit drop_yellow, bit mark_red_en);
    reg_write(R_TBL_DATA + 0, 32'(cir) | (32'(eir) << 16));
    reg_write(R_TBL_DATA + 4, 32'(cbs));
    reg_write(R_TBL_DATA + 8, 32'(ebs));
    reg_write(R_TBL_DATA + 12, 32'(cf) | (32'(drop_yellow) << 1) | (32'(mark_red_en) << 2));
    tbl_cmd(1, m, 1, 0);
    m_mtr[m] = '{
        cir: cir,
        eir: eir,
        cbs: cbs,
        ebs: ebs,
        cf: cf,
        drop_yellow: drop_yellow,
        mark_red_en: mark_red_en,
        c: cbs * ONE_BYTE,
        e: ebs * ONE_BYTE
    };
    m_mtr_used[m] = 1;
  endtask

  // ===========================================================================
  // Frame helpers
  // ===========================================================================

  function automatic int new_frame(int lane, int len, bit sh_valid, int sh, int tc);
    int s;
    s = next_serial;
    next_serial = next_serial + 1;
    if (trace) $display("tb_psf: %0d new frame %0d lane %0d", cycle, s, lane);
    frames[s] = '{
        lane: lane,
        len: len,
        lkp_none: 0,
        no_lookup: 0,
        eof_at: 64'h7FFF_FFFF_FFFF_FFFF,
        sh_valid: sh_valid,
        sh: sh,
        tc: tc,
        pre_drop: DROP_NONE,
        lkp_delay: int'($urandom_range(1, 12)),
        dec_delay: int'($urandom_range(1, 3)),
        gap: IFG_CYCLES,
        bytes: 0,
        ended: 0,
        decided: 0,
        passed: 0,
        flt: '{default: 0},
        yellow: 0
    };
    return s;
  endfunction

  task automatic send(int lane, int len, bit sh_valid, int sh, int tc);
    int s;
    s = new_frame(lane, len, sh_valid, sh, tc);
    send_frame(s);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(negedge clk);
      quiet = (dec_q.size() == 0 && dec_ev.size() == 0 && !dec_in.valid && lane_sum() == 0) ?
              quiet + 1 : 0;
    end
  endtask

  function automatic int lane_sum();
    int n;
    n = 0;
    for (int l = 0; l < LANES; l++) n += lane_busy[l];
    return n;
  endfunction

  task automatic start_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    for (int l = 0; l < LANES; l++) begin
      drv_beat[l] = '0;
      drv_lkp[l]  = '0;
    end
    dec_q.delete();
    dec_sq.delete();
    lkp_ev.delete();
    dec_ev.delete();
    for (int l = 0; l < LANES; l++) begin
      lane_q[l].delete();
      lane_ended[l] = 0;
      lk_out[l]     = 0;
      lk_want[l]    = -1;
      lk_req_nxt[l] = 0;
    end
    frames.delete();
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    logic [31:0] v;
    int n;
    n = 0;
    do begin
      reg_read(R_STATUS, v);
      n++;
    end while (!v[0] && n < 400);
    if (!v[0]) fail("INIT_DONE never set");
  endtask

  function automatic m_filter_t flt(bit enable, bit prio_any, int prio, int gate, int max_sdu,
                                    bit meter_en, int meter, bit block);
    return
    '{
        enable: enable,
        prio_any: prio_any,
        prio: prio,
        gate: gate,
        max_sdu: max_sdu,
        meter_en: meter_en,
        meter: meter,
        block: block
    }
    ;
  endfunction

  `include "tb_psf_tests.svh"
  `include "tb_psf_sgate.svh"
  `include "tb_psf_alternate.svh"
  `include "tb_psf_churn.svh"
  `include "tb_psf_lookup.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    reg_req       = '0;
    dec_ready_pct = 100;
    tod_ns_total  = 64'd5_000_000_000;
    for (int l = 0; l < LANES; l++) begin
      drv_beat[l]   = '0;
      drv_lkp[l]    = '0;
      drv_req[l]    = '0;
      lk_out[l]     = 0;
      lk_want[l]    = -1;
      lk_req_nxt[l] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "filters";
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    if (sgate_case(test_name)) run_sgate_test(test_name);
    else run_test(test_name);
    wait_idle();
    final_checks();
    if (errors == 0) begin
      $display("tb_psf: PASS %s decisions %0d ends %0d", test_name, checked_dec, checked_end);
    end else begin
      $display("tb_psf: FAIL %s errors %0d", test_name, errors);
    end
    $finish;
  end

endmodule
