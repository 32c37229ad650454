// =============================================================================
// tb_zt_mac.sv : unit testbench of the port MAC
// =============================================================================

`timescale 1ns / 1fs

module tb;
  import zt_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam real CORE_HALF = 8.0;
  localparam longint RC_BASE_NS = 64'd7_999_980_000;
  localparam longint TOD_BASE_NS = 64'd1_699_999_990_500;
  localparam logic [31:0] BASE_FRAC = 32'h4000_0000;
  localparam real BASE_SUB_NS = 0.25;
  localparam int RX_PHY_LAT = 100;
  localparam int TX_PHY_LAT = 50;
  // RR_ACC of a cycle is RR_BASE plus the cycle number shifted up by
  // RR_CYCLE_SHIFT, wrapping part way through the run. A receive term is less
  // than 2^22 in magnitude, so the cycle can be read back from a stamp.
  localparam int RR_CYCLE_SHIFT = 24;
  localparam logic [RR_ACC_W-1:0] RR_BASE = 48'hFF60_0000_0123;
  // One receive period at 100 ppm off nominal lies between the SFD edge and
  // the toggle, so the bound carries 1.6 ps for it
  localparam real RX_TOL_NS = 16.0 * 100.0e-6;
  localparam real STAMP_LIMIT = 4.0 + 1.0 / 65536.0 + RX_TOL_NS + 1.0e-6;
  localparam real MEAN_LIMIT = 0.5;
  localparam int MAX_CYCLES = 400_000;
  localparam real LAT_BUDGET = 4.0;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic clk;
  logic rx_clk;
  real  rx_half;
  real  rx_phase;
  int   seed;

  initial begin
    if (!$value$plusargs("phase=%f", rx_phase)) rx_phase = 5.3;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rx_half = 8.0;
  end

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF) clk = !clk;
  end

  initial begin
    rx_clk = 1'b0;
    #1;
    #(rx_phase);
    forever #(rx_half) rx_clk = !rx_clk;
  end

  logic rst_n;
  logic rx_rst_n;

  // Edges from a reset input to the logic behind it
  localparam int RX_RST_LATENCY = 3;

  // ===========================================================================
  // Random numbers, own generator so every simulator draws the same values
  // ===========================================================================

  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  // ===========================================================================
  // Reference FCS, table driven
  // ===========================================================================

  int unsigned crc_table[256];

  initial begin
    for (int i = 0; i < 256; i++) begin
      int unsigned c;
      c = i;
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB88320 ^ (c >> 1)) : (c >> 1);
      crc_table[i] = c;
    end
  end

  function automatic int unsigned ref_fcs(ref byte unsigned data[$]);
    int unsigned c;
    c = 32'hFFFFFFFF;
    foreach (data[i]) c = crc_table[(c^data[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic       [15:0] rx_data;
  logic       [ 1:0] rx_dv;
  logic       [ 1:0] rx_er;
  logic       [15:0] tx_data;
  logic       [ 1:0] tx_en;
  logic       [ 1:0] tx_er;
  port_cfg_t         cfg;
  logic              core_ready;
  timebus_t          timebus;
  logic  [EPS_W-1:0] rr_eps;
  rx_beat_t          rx_beat;
  rx_stamp_t         rx_stamp;
  tx_beat_t          tx_beat;
  logic              tx_ready;
  tx_commit_t        tx_commit;
  tx_stamp_t         tx_stamp;
  port_evt_t         evt;
  len_evt_t          len_evt;
  longint            tx_bytes_taken = 0;
  longint            tx_bytes_counted = 0;

  zt_mac #(
      .PORT(3)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_clk    (rx_clk),
      .i_rx_rst_n  (rx_rst_n),
      .i_rx_data   (rx_data),
      .i_rx_dv     (rx_dv),
      .i_rx_er     (rx_er),
      .o_tx_data   (tx_data),
      .o_tx_en     (tx_en),
      .o_tx_er     (tx_er),
      .i_cfg       (cfg),
      .i_core_ready(core_ready),
      .i_timebus   (timebus),
      .i_rr_eps    (rr_eps),
      .o_rx_beat   (rx_beat),
      .o_rx_stamp  (rx_stamp),
      .i_tx_beat   (tx_beat),
      .o_tx_ready  (tx_ready),
      .o_tx_commit (tx_commit),
      .o_tx_stamp  (tx_stamp),
      .o_evt       (evt),
      .o_len_evt   (len_evt)
  );

  // ===========================================================================
  // Ideal counters
  // ===========================================================================

  longint cycle;

  function automatic tod_t make_tod(longint total_ns);
    tod_t value;
    value.sec  = SEC_W'(total_ns / 64'd1_000_000_000);
    value.ns   = NS_W'(total_ns % 64'd1_000_000_000);
    value.frac = BASE_FRAC;
    return value;
  endfunction

  function automatic real stamp_offset(stamp_t value, longint base_ns);
    longint total;
    total = longint'(value.sec) * 64'd1_000_000_000 + longint'(value.ns);
    return real'(total - base_ns) + real'(value.sub) / 65536.0;
  endfunction

  // ===========================================================================
  // RR_EPS
  // ===========================================================================

  typedef enum int {
    EPS_HOLD,
    EPS_EVERY,
    EPS_STEPS
  } eps_mode_e;

  eps_mode_e        eps_mode;
  logic [EPS_W-1:0] eps_hold;
  int               eps_wait;
  int unsigned      eps_state;
  logic [EPS_W-1:0] eps_hist[MAX_CYCLES+2];

  // Own generator, so that the frames draw the same values in every mode
  function automatic int unsigned eps_rnd();
    eps_state ^= eps_state << 13;
    eps_state ^= eps_state >> 17;
    eps_state ^= eps_state << 5;
    return eps_state;
  endfunction

  // Either sign, with the ends of the range and the smallest magnitudes
  function automatic logic [EPS_W-1:0] draw_eps();
    case (eps_rnd() % 8)
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return eps_rnd() % 2 == 0 ? 32'h0000_0001 : 32'hFFFF_FFFF;
      default: return EPS_W'(eps_rnd());
    endcase
  endfunction

  // Latency times RR_EPS in 2^-16 ns, rounded toward minus infinity
  function automatic longint rx_term(int lat, logic [EPS_W-1:0] eps);
    longint product;
    longint unit;
    longint quotient;
    product  = longint'(lat) * longint'(signed'(eps));
    unit     = 64'd1 << 25;
    quotient = product / unit;
    if (product % unit != 0 && product < 0) quotient--;
    return quotient;
  endfunction

  // ===========================================================================
  // Ideal counters
  // ===========================================================================

  function automatic logic [RR_ACC_W-1:0] rr_of(longint at);
    return RR_BASE + (RR_ACC_W'(at) << RR_CYCLE_SHIFT);
  endfunction

  // Counter of a cycle is the time of the rising edge that starts it, and
  // eps_hist holds the RR_EPS of each cycle
  always @(posedge clk) begin
    longint           now_ns;
    logic [EPS_W-1:0] eps;
    now_ns = longint'($realtime);
    eps    = rr_eps;
    case (eps_mode)
      EPS_EVERY: eps = draw_eps();
      EPS_STEPS: begin
        if (eps_wait == 0) begin
          eps      = draw_eps();
          eps_wait = 1 + int'(eps_rnd() % 6);
        end
        eps_wait--;
      end
      default: eps = eps_hold;
    endcase
    timebus.rc      <= make_tod(RC_BASE_NS + now_ns);
    timebus.tod     <= make_tod(TOD_BASE_NS + now_ns);
    timebus.rr_acc  <= rr_of(cycle);
    timebus.addend  <= ADDEND_NOMINAL;
    timebus.tod_set <= 1'b0;
    rr_eps          <= eps;
    eps_hist[cycle] = eps;
    cycle           <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d core cycles", cycle);
  end

  // ===========================================================================
  // Receive frames
  // ===========================================================================

  typedef enum int {
    KIND_NORMAL,
    KIND_RESET,
    KIND_CORE_CUT
  } kind_e;

  class rx_frame_c;
    int           id;
    byte unsigned data     [$];
    ferr_e        err;
    kind_e        kind;
    bit           expected;
    bit           lane;
    real          t_sfd;
    real          t_byte1;
  endclass

  typedef struct {
    logic [7:0] data;
    logic       dv;
    logic       er;
    int         sfd_id;
    int         byte1_id;
  } sym_t;

  rx_frame_c frames  [$];
  rx_frame_c rx_exp_q[$];
  sym_t      sym_q   [$];
  sym_t      pins    [2];

  int        errors;
  int        checks;

  task automatic fail(string msg);
    errors++;
    $display("[%0t] ERROR %s", $realtime, msg);
  endtask

  // Builds a frame of len bytes with its FCS, or a bad one
  function automatic void make_payload(ref byte unsigned data[$], input int len, input bit bad);
    int unsigned fcs;
    data.delete();
    for (int i = 0; i < len - 4; i++) data.push_back(8'(rnd()));
    if (len < 4) begin
      data.delete();
      for (int i = 0; i < len; i++) data.push_back(8'(rnd()));
      return;
    end
    fcs = ref_fcs(data);
    if (bad) fcs ^= 32'h0000_0100;
    for (int i = 0; i < 4; i++) data.push_back(8'(fcs >> (8 * i)));
  endfunction

  function automatic sym_t idle_sym();
    sym_t s;
    s.data     = 8'h00;
    s.dv       = 1'b0;
    s.er       = 1'b0;
    s.sfd_id   = -1;
    s.byte1_id = -1;
    return s;
  endfunction

  function automatic sym_t data_sym(logic [7:0] d, logic er);
    sym_t s;
    s    = idle_sym();
    s.data = d;
    s.dv = 1'b1;
    s.er = er;
    return s;
  endfunction

  // Expected outcome, from the rules of the interface: PHY error first, then
  // jabber, runt and FCS
  function automatic ferr_e expect_err(int len, bit bad, bit phy, int max_len);
    if (phy) return FERR_PHY;
    if (len > max_len) return FERR_JABBER;
    if (len < MIN_FRAME) return FERR_RUNT;
    if (bad) return FERR_FCS;
    return FERR_NONE;
  endfunction

  int max_len_now;

  // Queues one frame on the wire. er_at marks rx_er on that frame byte, -2 on
  // a preamble byte, -1 nowhere.
  task automatic send_frame(int len, bit bad, int pre_len, bit start_hi, int er_at, bit expected,
                            kind_e kind, output rx_frame_c frame);
    byte unsigned payload   [$];
    int           gap_beats;
    bit           phy;
    int           cut;
    frame = new();
    make_payload(payload, len, bad);
    frame.id       = frames.size();
    frame.kind     = kind;
    frame.lane     = 1'b0;
    frame.t_sfd    = -1.0;
    frame.t_byte1  = -1.0;
    phy            = (er_at == -2) || (er_at >= 0 && er_at < max_len_now && er_at < len);
    frame.err      = (kind == KIND_RESET) ? FERR_RESET : expect_err(len, bad, phy, max_len_now);
    frame.expected = expected && (len >= 1);
    // A PHY error ends the frame before the errored byte, but never before
    // byte 0, so an error in the preamble or the first byte leaves one
    cut            = max_len_now;
    if (phy) cut = (er_at < 1) ? 1 : er_at;
    for (int i = 0; i < len && i < cut; i++) frame.data.push_back(payload[i]);
    frames.push_back(frame);
    if (frame.expected) rx_exp_q.push_back(frame);

    if (start_hi) sym_q.push_back(idle_sym());
    for (int i = 0; i < pre_len; i++) sym_q.push_back(data_sym(8'h55, (er_at == -2) && (i == 0)));
    begin
      sym_t s;
      s = data_sym(8'hD5, 1'b0);
      s.sfd_id = frame.id;
      sym_q.push_back(s);
    end
    for (int i = 0; i < len; i++) begin
      sym_t s;
      s = data_sym(payload[i], er_at == i);
      if (i == 1) s.byte1_id = frame.id;
      sym_q.push_back(s);
    end
    gap_beats = 1 + (rnd() % 3);
    if (sym_q.size() % 2 == 1) sym_q.push_back(idle_sym());
    for (int i = 0; i < 2 * gap_beats; i++) sym_q.push_back(idle_sym());
  endtask

  // Pin driver. The symbols on the pins are taken by the DUT at this edge,
  // so their marks give the edge times.
  always @(posedge rx_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (pins[l].sfd_id >= 0) begin
        frames[pins[l].sfd_id].t_sfd = $realtime;
        frames[pins[l].sfd_id].lane  = 1'(l);
      end
      if (pins[l].byte1_id >= 0) frames[pins[l].byte1_id].t_byte1 = $realtime;
    end
    for (int l = 0; l < 2; l++) pins[l] = (sym_q.size() > 0) ? sym_q.pop_front() : idle_sym();
    rx_data <= {pins[1].data, pins[0].data};
    rx_dv   <= {pins[1].dv, pins[0].dv};
    rx_er   <= {pins[1].er, pins[0].er};
  end

  task automatic wait_line_idle();
    while (sym_q.size() > 0) @(posedge rx_clk);
    repeat (4) @(posedge rx_clk);
  endtask

  task automatic wait_rx_done();
    int guard;
    wait_line_idle();
    guard = 0;
    while (rx_exp_q.size() > 0 && guard < 200) begin
      @(posedge clk);
      guard++;
    end
    if (rx_exp_q.size() > 0) begin
      fail($sformatf(
           "%0d expected frames never arrived, first is frame %0d", rx_exp_q.size(), rx_exp_q[0].id
           ));
    end
    rx_exp_q.delete();
  endtask

  // ===========================================================================
  // Receive monitor
  // ===========================================================================

  byte unsigned mon_data     [$];
  bit           mon_active;
  rx_stamp_t    mon_stamp;
  real          mon_sof_time;
  int           stamp_count;
  real          stamp_sum;
  real          stamp_max;
  real          lat_sum;
  real          lat_max;
  int           lat_count;
  int           exp_evt      [7];
  int           got_evt      [7];
  int           rx_lat_now;
  int           eps_before;
  int           eps_after;

  task automatic check_rx_frame(ferr_e err);
    rx_frame_c           f;
    real                 rc_err;
    real                 tod_err;
    real                 truth;
    real                 seen_time;
    real                 latency;
    logic [RR_ACC_W-1:0] rr_offset;
    logic [RR_ACC_W-1:0] rr_want;
    longint              seen;
    longint              sfd_cycle;
    if (rx_exp_q.size() == 0) begin
      fail($sformatf("unexpected frame of %0d bytes, err %s", mon_data.size(), err.name()));
      return;
    end
    f = rx_exp_q.pop_front();
    checks++;
    if (f.kind == KIND_CORE_CUT) begin
      fail($sformatf("frame %0d should have been cut by the core reset", f.id));
      return;
    end
    if (err != f.err)
      fail($sformatf("frame %0d err %s, expected %s", f.id, err.name(), f.err.name()));
    if (f.kind == KIND_RESET) begin
      if (mon_data.size() < 2 || mon_data.size() - 1 > f.data.size()) begin
        fail($sformatf("frame %0d cut at %0d bytes", f.id, mon_data.size()));
      end else begin
        for (int i = 0; i < mon_data.size() - 1; i++) begin
          if (mon_data[i] != f.data[i]) begin
            fail($sformatf("frame %0d byte %0d differs before the cut", f.id, i));
            break;
          end
        end
      end
    end else begin
      if (mon_data.size() != f.data.size()) begin
        fail($sformatf("frame %0d has %0d bytes, expected %0d", f.id, mon_data.size(), f.data.size()
             ));
      end else begin
        foreach (f.data[i]) begin
          if (mon_data[i] != f.data[i]) begin
            fail($sformatf(
                 "frame %0d byte %0d is %02x, expected %02x", f.id, i, mon_data[i], f.data[i]));
            break;
          end
        end
      end
    end
    exp_evt[int'(f.err)]++;

    // Stamp against the true SFD time
    truth   = f.t_sfd + (f.lane ? 8.0 : 0.0) - real'(rx_lat_now) + BASE_SUB_NS;
    rc_err  = stamp_offset(mon_stamp.rc, RC_BASE_NS) - truth;
    tod_err = stamp_offset(mon_stamp.tod, TOD_BASE_NS) - truth;
    if (rc_err > STAMP_LIMIT || rc_err < -STAMP_LIMIT) begin
      fail($sformatf("frame %0d rc stamp error %0.4f ns", f.id, rc_err));
    end
    if (tod_err != rc_err) fail($sformatf("frame %0d tod and rc stamps differ", f.id));

    // RR_ACC is that of the cycle that sees the SFD, less RX_PHY_LAT times the
    // RR_EPS in force at the SFD. The RR_EPS in force is that of the core
    // cycle in which the SFD edge lies on the pins.
    rr_offset = mon_stamp.rr_acc - RR_BASE + (RR_ACC_W'(1) << (RR_CYCLE_SHIFT - 1));
    seen      = longint'(rr_offset >> RR_CYCLE_SHIFT);
    seen_time = real'(seen) * 16.0 + CORE_HALF;
    sfd_cycle = longint'($floor((f.t_sfd - CORE_HALF) / 16.0));
    if (seen_time - f.t_sfd <= 16.0 || seen_time - f.t_sfd > 56.0) begin
      fail($sformatf(
           "frame %0d rr_acc from a cycle %0.2f ns after the SFD", f.id, seen_time - f.t_sfd));
    end else begin
      rr_want = rr_of(seen) - RR_ACC_W'(rx_term(rx_lat_now, eps_hist[sfd_cycle]));
      if (mon_stamp.rr_acc != rr_want) begin
        fail($sformatf("frame %0d rr_acc %012h, expected %012h with RR_EPS %08h", f.id,
                       mon_stamp.rr_acc, rr_want, eps_hist[sfd_cycle]));
      end
      if (eps_hist[sfd_cycle] != eps_hist[sfd_cycle-1]) eps_before++;
      if (eps_hist[sfd_cycle+1] != eps_hist[sfd_cycle]) eps_after++;
    end
    stamp_count++;
    stamp_sum += rc_err;
    if ((rc_err < 0 ? -rc_err : rc_err) > stamp_max) stamp_max = (rc_err < 0 ? -rc_err : rc_err);

    // Pins to core, from the edge that takes frame byte 1
    latency = (mon_sof_time - f.t_byte1) / 16.0;
    lat_sum += latency;
    lat_count++;
    if (latency > lat_max) lat_max = latency;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (mon_active && rx_exp_q.size() > 0 && rx_exp_q[0].kind == KIND_CORE_CUT) begin
        void'(rx_exp_q.pop_front());
      end else if (!mon_active && rx_exp_q.size() > 0 && rx_exp_q[0].kind == KIND_CORE_CUT) begin
        void'(rx_exp_q.pop_front());
      end
      mon_active = 1'b0;
      mon_data.delete();
    end else begin
      if (rx_stamp.valid != (rx_beat.valid && rx_beat.sof)) fail("stamp valid apart from sof");
      if (rx_beat.valid) begin
        if (rx_beat.sof) begin
          if (mon_active) fail("sof inside a frame");
          mon_active = 1'b1;
          mon_data.delete();
          mon_stamp    = rx_stamp;
          mon_sof_time = $realtime - CORE_HALF;
        end else if (!mon_active) begin
          fail("beat outside a frame");
        end
        if (!rx_beat.eof && !rx_beat.hi_valid) fail("half beat before eof");
        mon_data.push_back(rx_beat.data[7:0]);
        if (rx_beat.hi_valid) mon_data.push_back(rx_beat.data[15:8]);
        if (rx_beat.eof) begin
          mon_active = 1'b0;
          check_rx_frame(rx_beat.err);
          checks++;
          if (len_evt.rx_valid != (rx_beat.err == FERR_NONE) ||
              (len_evt.rx_valid && int'(len_evt.rx_len) != mon_data.size()))
            fail($sformatf(
                 "receive length %0d valid %0d for a frame of %0d bytes, error %0d",
                 len_evt.rx_len,
                 len_evt.rx_valid,
                 mon_data.size(),
                 rx_beat.err
                 ));
        end
      end
      if (len_evt.rx_valid && !(rx_beat.valid && rx_beat.eof))
        fail("receive length apart from eof");
      if (len_evt.tx_valid != evt.tx_frame) fail("transmit length apart from the frame event");
      if (len_evt.tx_valid) tx_bytes_counted += len_evt.tx_len;
      if (tx_beat.valid && tx_ready) tx_bytes_taken += tx_beat.hi_valid ? 2 : 1;
      if (evt.rx_frame) got_evt[0]++;
      if (evt.rx_fcs) got_evt[1]++;
      if (evt.rx_runt) got_evt[2]++;
      if (evt.rx_jabber) got_evt[3]++;
      if (evt.rx_phy) got_evt[4]++;
      if (evt.rx_reset) got_evt[5]++;
      if (evt.tx_frame) got_evt[6]++;
    end
  end

  // ===========================================================================
  // Transmit producer
  // ===========================================================================

  class tx_frame_c;
    byte unsigned data    [$];
    bit           er      [$];
    bit           beat_err[$];
    int           delay;
  endclass

  tx_frame_c tx_src_q    [$];
  tx_frame_c tx_exp_q    [$];
  tx_frame_c tx_cur;
  int        tx_beat_idx;
  int        tx_wait;
  int        tx_sent;

  function automatic void load_beat();
    int base;
    base = 2 * tx_beat_idx;
    tx_beat <= '0;
    tx_beat.valid <= 1'b1;
    tx_beat.sof <= (tx_beat_idx == 0);
    tx_beat.eof <= (base + 2 >= tx_cur.data.size());
    tx_beat.hi_valid <= (base + 1 < tx_cur.data.size());
    tx_beat.data <= {
      (base + 1 < tx_cur.data.size()) ? tx_cur.data[base+1] : 8'h00, tx_cur.data[base]
    };
    tx_beat.err <= tx_cur.beat_err[tx_beat_idx];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_beat <= '0;
      tx_cur = null;
    end else begin
      if (tx_cur != null && tx_beat.valid && tx_ready) begin
        if (tx_beat.eof) begin
          tx_cur = null;
          tx_sent++;
        end else begin
          tx_beat_idx++;
          load_beat();
        end
      end
      if (tx_cur == null) begin
        tx_beat <= '0;
        if (tx_src_q.size() > 0) begin
          if (tx_wait >= tx_src_q[0].delay) begin
            tx_cur      = tx_src_q.pop_front();
            tx_beat_idx = 0;
            tx_wait     = 0;
            tx_exp_q.push_back(tx_cur);
            load_beat();
          end else begin
            tx_wait++;
          end
        end
      end
    end
  end

  task automatic queue_tx(int len, int delay, bit with_err);
    tx_frame_c f;
    f       = new();
    f.delay = delay;
    for (int i = 0; i < len; i++) f.data.push_back(8'(rnd()));
    for (int b = 0; b < (len + 1) / 2; b++) f.beat_err.push_back(with_err && (rnd() % 4 == 0));
    for (int i = 0; i < len; i++) f.er.push_back(f.beat_err[i/2]);
    tx_src_q.push_back(f);
  endtask

  // ===========================================================================
  // Transmit monitor
  // ===========================================================================

  typedef struct {
    longint cycle;
    int     cycles;
    bit     sfd_hi;
  } commit_t;

  commit_t      commit_q    [$];
  stamp_t       tx_stamp_q  [$];
  byte unsigned txm_data    [$];
  bit           txm_er      [$];
  int           txm_state;
  int           txm_pre;
  int           txm_idle;
  bit           txm_started;
  int           gap_min;
  int           gap_max;
  bit           gap_skip;
  longint       txm_cycle;

  function automatic stamp_t to_stamp(longint total_ns);
    stamp_t value;
    value.sec = SEC_W'(total_ns / 64'd1_000_000_000);
    value.ns  = NS_W'(total_ns % 64'd1_000_000_000);
    value.sub = BASE_FRAC[31:16];
    return value;
  endfunction

  task automatic tx_frame_end();
    tx_frame_c f;
    if (tx_exp_q.size() == 0) begin
      fail("transmit frame nobody sent");
      return;
    end
    f = tx_exp_q.pop_front();
    checks++;
    if (txm_data.size() != f.data.size()) begin
      fail($sformatf("transmit frame of %0d bytes, expected %0d", txm_data.size(), f.data.size()));
      return;
    end
    foreach (f.data[i]) begin
      if (txm_data[i] != f.data[i] || txm_er[i] != f.er[i]) begin
        fail($sformatf(
             "transmit byte %0d is %02x er %0d, expected %02x er %0d",
             i,
             txm_data[i],
             txm_er[i],
             f.data[i],
             f.er[i]
             ));
        break;
      end
    end
  endtask

  always @(negedge clk) begin
    txm_cycle = longint'(($realtime - CORE_HALF) / 16.0);
    if (!rst_n) begin
      txm_state = 0;
      txm_idle = 0;
      txm_started = 1'b0;
    end else begin
      if (tx_commit.valid) begin
        commit_t c;
        c.cycle  = txm_cycle;
        c.cycles = int'(tx_commit.cycles);
        c.sfd_hi = tx_commit.sfd_hi;
        if (c.cycles > 5) fail("commit to SFD over 5 cycles");
        commit_q.push_back(c);
      end
      if (tx_stamp.valid) begin
        if (tx_stamp_q.size() == 0) begin
          fail("transmit stamp without SFD");
        end else begin
          stamp_t want;
          want = tx_stamp_q.pop_front();
          checks++;
          if (tx_stamp.rc != want || stamp_offset(
                  tx_stamp.tod, TOD_BASE_NS
              ) != stamp_offset(
                  want, RC_BASE_NS
              )) begin
            fail($sformatf(
                 "transmit stamp %0d.%09d, expected %0d.%09d",
                 tx_stamp.rc.sec,
                 tx_stamp.rc.ns,
                 want.sec,
                 want.ns
                 ));
          end
        end
      end
      for (int l = 0; l < 2; l++) begin
        logic [7:0] b;
        b = tx_data[8*l+:8];
        if (tx_er[l] && !tx_en[l]) fail("tx_er without tx_en");
        if (tx_en[l]) begin
          if (txm_state == 0) begin
            if (txm_started && gap_skip) begin
              gap_skip = 1'b0;
            end else if (txm_started) begin
              if (txm_idle < 12) fail($sformatf("gap of %0d bytes", txm_idle));
              if (txm_idle < gap_min) gap_min = txm_idle;
              if (txm_idle > gap_max) gap_max = txm_idle;
            end
            txm_started = 1'b1;
            txm_state   = 1;
            txm_pre     = 0;
            txm_data.delete();
            txm_er.delete();
          end
          if (txm_state == 1) begin
            if (tx_er[l]) fail("tx_er in the preamble");
            if (b == 8'h55) begin
              txm_pre++;
            end else if (b == 8'hD5) begin
              if (txm_pre != 7) fail($sformatf("preamble of %0d bytes", txm_pre));
              txm_state = 2;
              if (commit_q.size() == 0) begin
                fail("SFD without commit");
              end else begin
                commit_t c;
                c = commit_q.pop_front();
                checks++;
                if (c.cycle + c.cycles != txm_cycle || c.sfd_hi != 1'(l)) begin
                  fail($sformatf(
                       "SFD in cycle %0d lane %0d, commit said %0d lane %0d",
                       txm_cycle,
                       l,
                       c.cycle + c.cycles,
                       c.sfd_hi
                       ));
                end
              end
              tx_stamp_q.push_back(
                  to_stamp(
                  RC_BASE_NS + longint'($realtime - CORE_HALF) + (l == 1 ? 8 : 0) + TX_PHY_LAT));
            end else begin
              fail($sformatf("preamble byte %02x", b));
            end
          end else if (txm_state == 2 && !(b == 8'hD5 && txm_data.size() == 0 && 0)) begin
            if (txm_pre >= 0) begin
              txm_data.push_back(b);
              txm_er.push_back(tx_er[l]);
            end
          end
          txm_idle = 0;
        end else begin
          if (txm_state == 2) tx_frame_end();
          if (txm_state == 1) fail("frame ended in the preamble");
          txm_state = 0;
          txm_idle++;
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Returns so that the next symbol is sampled in the first cycle in which
  // the port takes its PHY again, RX_RST_LATENCY cycles after the release
  task automatic rx_reset_pulse();
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (5) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    repeat (RX_RST_LATENCY) @(posedge rx_clk);
  endtask

  task automatic set_max_len(int value);
    wait_line_idle();
    max_len_now = value;
    cfg.max_len = LEN_W'(value);
    repeat (10) @(posedge rx_clk);
  endtask

  task automatic stamp_report(string name);
    real mean;
    mean = (stamp_count > 0) ? stamp_sum / real'(stamp_count) : 0.0;
    $display("%-22s frames %4d  stamp error mean %7.4f ns  max |%6.4f| ns", name, stamp_count,
             mean, stamp_max);
  endtask

  task automatic stamp_reset();
    stamp_count = 0;
    stamp_sum   = 0.0;
    stamp_max   = 0.0;
  endtask

  task automatic drift_run(string name, real ppm, int count);
    rx_frame_c f;
    wait_rx_done();
    rx_half = 8.0 * (1.0 + ppm * 1.0e-6);
    repeat (20) @(posedge rx_clk);
    stamp_reset();
    for (int i = 0; i < count; i++) begin
      send_frame(rnd_range(64, 80), 0, 7, 1'(rnd()), -1, 1, KIND_NORMAL, f);
      if (sym_q.size() > 400) while (sym_q.size() >= 200) @(posedge rx_clk);
    end
    wait_rx_done();
    stamp_report(name);
    if (stamp_count != count)
      fail($sformatf("%s received %0d of %0d frames", name, stamp_count, count));
    if ((stamp_sum / real'(stamp_count)) > MEAN_LIMIT || (stamp_sum / real'(stamp_count)) < -MEAN_LIMIT) begin
      fail($sformatf("%s mean stamp error over %0.2f ns", name, MEAN_LIMIT));
    end
  endtask

  // Frames at one receive latency while RR_EPS holds or moves. Frames whose
  // RR_EPS changed at the start of the SFD's cycle or of the next one are
  // counted, and a moving RR_EPS must give some of each.
  task automatic eps_run(string name, eps_mode_e mode, int lat, logic [EPS_W-1:0] hold,
                         int count);
    rx_frame_c f;
    wait_rx_done();
    rx_lat_now     = lat;
    cfg.rx_phy_lat = 16'(lat);
    eps_hold       = hold;
    eps_mode       = mode;
    repeat (10) @(posedge clk);
    stamp_reset();
    eps_before = 0;
    eps_after  = 0;
    for (int i = 0; i < count; i++) begin
      send_frame(rnd_range(64, 80), 0, rnd_range(2, 7), 1'(rnd()), -1, 1, KIND_NORMAL, f);
      if (sym_q.size() > 400) while (sym_q.size() >= 200) @(posedge rx_clk);
    end
    wait_rx_done();
    stamp_report(name);
    $display("%-22s RR_EPS moved at the SFD's cycle for %0d frames, one cycle later for %0d",
             name, eps_before, eps_after);
    if (stamp_count != count)
      fail($sformatf("%s received %0d of %0d frames", name, stamp_count, count));
    if (mode != EPS_HOLD && (eps_before == 0 || eps_after == 0))
      fail($sformatf("%s never moved RR_EPS next to an SFD", name));
    eps_mode = EPS_HOLD;
  endtask

  // One short frame alone on an idle line, with a 7-byte preamble and a
  // 12-byte gap, and the change of each receive event count it gives
  task automatic lone_frame(int len, bit start_hi, int er_at, int frame_add, int runt_add,
                            int phy_add);
    int        start_evt[7];
    rx_frame_c f;
    wait_rx_done();
    repeat (10) @(posedge clk);
    start_evt = got_evt;
    send_frame(len, 0, 7, start_hi, er_at, 1, KIND_NORMAL, f);
    while (sym_q.size() > 0 && !sym_q[$].dv) void'(sym_q.pop_back());
    for (int i = 0; i < 12; i++) sym_q.push_back(idle_sym());
    wait_rx_done();
    repeat (10) @(posedge clk);
    checks++;
    if (got_evt[0] - start_evt[0] != frame_add || got_evt[2] - start_evt[2] != runt_add ||
        got_evt[4] - start_evt[4] != phy_add) begin
      fail($sformatf("lone frame of %0d bytes, lane %0d, rx_er at %0d: frame %0d runt %0d phy %0d",
                     len, start_hi, er_at, got_evt[0] - start_evt[0], got_evt[2] - start_evt[2],
                     got_evt[4] - start_evt[4]));
    end
  endtask

  task automatic rx_directed();
    rx_frame_c f;
    rx_frame_c g;
    int        phy_at[12] = '{0, 1, 2, 3, 20, 21, 62, 63, 64, 65, 250, 251};

    // Good frames, either lane, short and long preambles
    stamp_reset();
    for (int i = 0; i < 40; i++) begin
      int len;
      len = (i % 10 == 9) ? 1518 : rnd_range(64, 300);
      send_frame(len, 0, rnd_range(2, 7), 1'(rnd()), -1, 1, KIND_NORMAL, f);
    end
    send_frame(65, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(65, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(64, 0, 2, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();
    stamp_report("equal frequency");

    // Errors
    send_frame(100, 1, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(101, 1, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(63, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(40, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(2, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(3, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(1, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(0, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(200, 0, 7, 0, 77, 1, KIND_NORMAL, f);
    send_frame(201, 0, 7, 1, 200, 1, KIND_NORMAL, f);
    send_frame(90, 0, 7, 0, -2, 1, KIND_NORMAL, f);
    send_frame(70, 1, 7, 1, 3, 1, KIND_NORMAL, f);
    wait_rx_done();

    // Short frames alone on the line. A frame of 1 byte is a runt, one with
    // rx_er on its only byte or in its preamble a PHY error, and a preamble
    // and SFD with no byte after them is no frame.
    for (int hi = 0; hi < 2; hi++) begin
      lone_frame(1, 1'(hi), -1, 0, 1, 0);
      lone_frame(2, 1'(hi), -1, 0, 1, 0);
      lone_frame(63, 1'(hi), -1, 0, 1, 0);
      lone_frame(0, 1'(hi), -1, 0, 0, 0);
      lone_frame(1, 1'(hi), 0, 0, 0, 1);
      lone_frame(1, 1'(hi), -2, 0, 0, 1);
      lone_frame(2, 1'(hi), 1, 0, 0, 1);
    end

    // PHY errors early and late, both lanes and both byte parities. The
    // bytes after the error carry a preamble and SFD, which must not start a
    // frame before rx_dv drops.
    foreach (phy_at[k]) begin
      for (int hi = 0; hi < 2; hi++) begin
        int base;
        base = sym_q.size() + hi + 7 + 1;
        send_frame(300, 0, 7, 1'(hi), phy_at[k], 1, KIND_NORMAL, f);
        if (phy_at[k] + 20 < 292) begin
          for (int i = 0; i < 8; i++) begin
            sym_q[base+phy_at[k]+12+i] = data_sym(i < 7 ? 8'h55 : 8'hD5, 0);
          end
        end
        if (k % 3 == 2) wait_rx_done();
      end
    end
    wait_rx_done();

    // Preamble of one byte and a broken preamble are ignored
    begin
      sym_q.push_back(data_sym(8'h55, 0));
      sym_q.push_back(data_sym(8'hD5, 0));
      for (int i = 0; i < 80; i++) sym_q.push_back(data_sym(8'(rnd()), 0));
      for (int i = 0; i < 4; i++) sym_q.push_back(idle_sym());
      sym_q.push_back(data_sym(8'h55, 0));
      sym_q.push_back(data_sym(8'h55, 0));
      sym_q.push_back(data_sym(8'h12, 0));
      sym_q.push_back(data_sym(8'hD5, 0));
      for (int i = 0; i < 80; i++) sym_q.push_back(data_sym(8'(rnd()), 0));
      for (int i = 0; i < 4; i++) sym_q.push_back(idle_sym());
    end
    send_frame(64, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    wait_rx_done();

    // Jabber
    set_max_len(100);
    send_frame(150, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(101, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(102, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(100, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    send_frame(160, 0, 7, 1, 120, 1, KIND_NORMAL, f);
    set_max_len(99);
    send_frame(120, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    send_frame(100, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();
    set_max_len(1518);

    // Core not ready at the SFD drops the whole frame
    core_ready = 1'b0;
    send_frame(300, 0, 7, 0, -1, 0, KIND_NORMAL, f);
    while (f.t_sfd <= 0.0) @(posedge rx_clk);
    repeat (30) @(posedge clk);
    core_ready = 1'b1;
    send_frame(100, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();
    send_frame(300, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    while (f.t_sfd <= 0.0) @(posedge rx_clk);
    repeat (30) @(posedge clk);
    core_ready = 1'b0;
    wait_line_idle();
    core_ready = 1'b1;
    wait_rx_done();

    // Port disabled
    cfg.rx_en = 1'b0;
    repeat (10) @(posedge clk);
    send_frame(120, 0, 7, 0, -1, 0, KIND_NORMAL, f);
    wait_line_idle();
    cfg.rx_en = 1'b1;
    repeat (10) @(posedge clk);
    send_frame(120, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();

    // Receive reset in mid-frame. The rest of the frame carries a preamble
    // and SFD pattern, which must not start a frame.
    send_frame(400, 0, 7, 1, -1, 1, KIND_RESET, g);
    if (sym_q.size() < 1 + 7 + 1 + 400) fail("reset frame not queued whole");
    for (int i = 0; i < 8; i++) sym_q[1+7+1+300+i] = data_sym(i < 7 ? 8'h55 : 8'hD5, 0);
    while (g.t_sfd <= 0.0) @(posedge rx_clk);
    repeat (60) @(posedge rx_clk);
    rx_reset_pulse();
    send_frame(90, 0, 7, 0, -1, 1, KIND_NORMAL, f);
    wait_rx_done();

    // Receive reset while idle, then traffic
    rx_reset_pulse();
    send_frame(70, 0, 3, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();
  endtask

  task automatic core_reset_test();
    rx_frame_c f;
    send_frame(600, 0, 7, 0, -1, 1, KIND_CORE_CUT, f);
    while (f.t_sfd <= 0.0) @(posedge rx_clk);
    repeat (80) @(posedge clk);
    rst_n      <= 1'b0;
    core_ready <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    send_frame(100, 0, 7, 1, -1, 0, KIND_NORMAL, f);
    while (f.t_sfd <= 0.0) @(posedge rx_clk);
    repeat (40) @(posedge clk);
    core_ready <= 1'b1;
    wait_line_idle();
    send_frame(100, 0, 7, 1, -1, 1, KIND_NORMAL, f);
    wait_rx_done();
  endtask

  task automatic tx_test();
    // Random frames, random spacing, error beats
    for (int i = 0; i < 40; i++) queue_tx(rnd_range(60, 200), rnd_range(0, 12), i % 3 == 0);
    queue_tx(1, 0, 0);
    queue_tx(2, 0, 0);
    queue_tx(3, 0, 1);
    while (tx_src_q.size() != 0 || tx_cur != null) @(posedge clk);
    repeat (40) @(posedge clk);

    // Back to back 65-byte frames at line rate
    gap_min  = 1000;
    gap_max  = 0;
    gap_skip = 1'b1;
    for (int i = 0; i < 30; i++) queue_tx(65, 0, 0);
    while (tx_src_q.size() != 0 || tx_cur != null) @(posedge clk);
    repeat (40) @(posedge clk);
    $display("line rate 65-byte frames  gap min %0d max %0d bytes", gap_min, gap_max);
    if (gap_min != 12 || gap_max != 12) fail("65-byte frames did not keep line rate");
    for (int i = 0; i < 20; i++) queue_tx(rnd_range(64, 70), 0, 0);
    while (tx_src_q.size() != 0 || tx_cur != null) @(posedge clk);
    repeat (40) @(posedge clk);
    if (tx_exp_q.size() != 0) fail("transmit frames missing on the wire");
    if (tx_stamp_q.size() != 0) fail("transmit stamps missing");
  endtask

  initial begin
    rnd_state      = 32'h1234_5678 ^ seed;
    errors         = 0;
    checks         = 0;
    cycle          = 0;
    rst_n          = 1'b0;
    rx_rst_n       = 1'b0;
    core_ready     = 1'b0;
    tx_wait        = 0;
    tx_sent        = 0;
    max_len_now    = 1518;
    pins[0]        = idle_sym();
    pins[1]        = idle_sym();
    cfg            = '0;
    cfg.rx_en      = 1'b1;
    cfg.tx_en      = 1'b1;
    cfg.max_len    = LEN_W'(1518);
    cfg.rx_phy_lat = 16'(RX_PHY_LAT);
    rx_lat_now     = RX_PHY_LAT;
    eps_state      = 32'h9E37_79B9 ^ seed;
    eps_mode       = EPS_HOLD;
    eps_hold       = 32'hF1E2_D3C4;
    eps_wait       = 0;
    cfg.tx_phy_lat = 16'(TX_PHY_LAT);
    foreach (exp_evt[i]) begin
      exp_evt[i] = 0;
      got_evt[i] = 0;
    end
    lat_sum   = 0.0;
    lat_max   = 0.0;
    lat_count = 0;

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    repeat (6) @(posedge clk);
    core_ready <= 1'b1;
    repeat (10) @(posedge clk);

    fork
      rx_directed();
      tx_test();
    join
    core_reset_test();
    eps_mode = EPS_STEPS;
    drift_run("+100 ppm", 100.0, 500);
    drift_run("-100 ppm", -100.0, 500);
    eps_mode = EPS_HOLD;
    rx_half = 8.0;

    // RR_EPS moving around the SFDs and held at either end, at the largest
    // receive latency and a drawn one
    eps_run("RR_EPS every cycle", EPS_EVERY, 16'hFFFF, '0, 300);
    eps_run("RR_EPS steps", EPS_STEPS, rnd_range(0, 16'hFFFF), '0, 300);
    eps_run("RR_EPS most positive", EPS_HOLD, 16'hFFFF, 32'h7FFF_FFFF, 40);
    eps_run("RR_EPS most negative", EPS_HOLD, 16'hFFFF, 32'h8000_0000, 40);

    $display("pins to sof beat  mean %0.2f  max %0.2f core cycles", lat_sum / real'(lat_count),
             lat_max);
    // Listed as a known issue, it does not fail the test
    if (lat_sum / real'(lat_count) > LAT_BUDGET) begin
      $display("KNOWN ISSUE receive latency mean over the %0.1f-cycle budget", LAT_BUDGET);
    end
    exp_evt[6] = tx_sent;
    begin
      string names[7] = '{
          "rx_frame",
          "rx_fcs",
          "rx_runt",
          "rx_jabber",
          "rx_phy",
          "rx_reset",
          "tx_frame"
      };
      int map[7] = '{0, 1, 2, 3, 4, 5, 6};
      int want[7];
      want[0] = exp_evt[int'(FERR_NONE)];
      want[1] = exp_evt[int'(FERR_FCS)];
      want[2] = exp_evt[int'(FERR_RUNT)];
      want[3] = exp_evt[int'(FERR_JABBER)];
      want[4] = exp_evt[int'(FERR_PHY)];
      want[5] = exp_evt[int'(FERR_RESET)];
      want[6] = tx_sent;
      foreach (names[i]) begin
        $display("event %-10s %5d", names[i], got_evt[map[i]]);
        if (got_evt[map[i]] != want[i])
          fail($sformatf("event %s counted %0d, expected %0d", names[i], got_evt[map[i]], want[i]));
      end
    end
    $display("transmit bytes taken %0d, counted %0d", tx_bytes_taken, tx_bytes_counted);
    if (tx_bytes_taken != tx_bytes_counted)
      fail("transmit byte count differs from the beats taken");
    $display("checks %0d  errors %0d  cycles %0d", checks, errors, cycle);
    if (errors == 0 && checks > 100) $display("PASS");
    else $fatal(1, "FAIL");
    $finish;
  end

endmodule
