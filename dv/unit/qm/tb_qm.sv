// =============================================================================
// tb_qm.sv : unit testbench of the cell buffer and queue manager
// =============================================================================

`timescale 1ns / 1ps

module tb_qm;

  import zt_pkg::*;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  localparam int CLK_NS = 16;
  localparam int SERIAL_AT = 6;

  // Latest decision of an IPv6 Delay_Resp with a tag, as bytes stored when the
  // buffer takes it: byte 120, then 5 cycles through the lane, 31 of lookup
  // and 54 behind eighteen decisions. Admission adds 3 cycles before the
  // writer sees it, which puts the frame in its fifth cell.
  localparam int LATE_DEC_BYTE = 120 + 2 * (5 + 31 + 54);
  localparam int SPARE_CELLS = (LATE_DEC_BYTE + 2 * 3) / 64 + 1;

  // Cells of each writer's store: frames with a decision point in the last
  // 96 + 32 + 60 cycles, two cells in every 32 cycles, and three more
  localparam int STORE_CELLS = (96 + 32 + 60) / 16 + 3;
  localparam int PART_CELLS = STORE_CELLS * NUM_BPORTS;

  string                                  test_name;
  int                                     seed;
  int                                     num_frames;
  int                                     watchdog;
  int                                     min_len;
  int                                     max_len;
  int                                     lock_step;
  int                                     mcast_pct;
  int                                     err_pct;
  int                                     late_dec_pct;
  int                                     ready_pct;
  int                                     host_in;
  int                                     block_until;
  int                                     block_mask;
  int                                     expect_drops;
  int                                     rsv_queue;
  int                                     rsv_cells;
  int                                     be_queue_port;
  int                                     burst;
  int                                     burst_skew;
  int                                     burst_host;
  int                                     host_b2b;
  int                                     host_frames;
  int                                     host_long_pct;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;
  logic                                   ready;
  timebus_t                               timebus;
  qcfg_t     [  NUM_QUEUES:0]             qcfg;
  port_cfg_t [NUM_BPORTS-1:0]             port_cfg;
  rx_beat_t  [ NUM_PORTS-1:0]             rx_beat;
  logic      [NUM_BPORTS-1:0]             sdu_err;
  rx_stamp_t [ NUM_PORTS-1:0]             rx_stamp;
  rx_beat_t                               host_beat;
  rx_stamp_t                              host_stamp;
  htx_user_t                              host_user;
  frame_id_t [NUM_BPORTS-1:0]             frame_id;
  dec_t                                   dec;
  logic                                   dec_ready;
  qhead_t    [ NUM_PORTS-1:0][NUM_TC-1:0] qhead;
  eg_grant_t [ NUM_PORTS-1:0]             grant;
  eg_word_t  [ NUM_PORTS-1:0]             eg_word;
  desc_t     [ NUM_PORTS-1:0]             eg_desc;
  logic      [ NUM_PORTS-1:0]             eg_ready;
  logic                                   htx_tvalid;
  logic                                   htx_tready;
  logic      [          31:0]             htx_tdata;
  logic      [           3:0]             htx_tkeep;
  logic                                   htx_tlast;
  logic      [HTX_USER_W-1:0]             htx_tuser;
  logic                                   hrx_tvalid;
  logic                                   hrx_tready;
  logic      [          31:0]             hrx_tdata;
  logic      [           3:0]             hrx_tkeep;
  logic                                   hrx_tlast;
  logic      [HRX_USER_W-1:0]             hrx_tuser;
  port_evt_t [NUM_BPORTS-1:0]             evt;
  qm_stat_t                               stat;

  zt_qm u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_ready     (ready),
      .i_core_ready(ready),
      .i_timebus   (timebus),
      .i_qcfg      (qcfg),
      .i_port_cfg  (port_cfg),
      .i_rx_beat   (rx_beat),
      .i_sdu_err   (sdu_err),
      .i_rx_stamp  (rx_stamp),
      .o_host_beat (host_beat),
      .o_host_stamp(host_stamp),
      .o_host_user (host_user),
      .o_frame_id  (frame_id),
      .i_dec       (dec),
      .o_dec_ready (dec_ready),
      .o_qhead     (qhead),
      .i_grant     (grant),
      .o_eg_word   (eg_word),
      .o_eg_desc   (eg_desc),
      .i_eg_ready  (eg_ready),
      .i_htx_tvalid(htx_tvalid),
      .o_htx_tready(htx_tready),
      .i_htx_tdata (htx_tdata),
      .i_htx_tkeep (htx_tkeep),
      .i_htx_tlast (htx_tlast),
      .i_htx_tuser (htx_tuser),
      .o_hrx_tvalid(hrx_tvalid),
      .i_hrx_tready(hrx_tready),
      .o_hrx_tdata (hrx_tdata),
      .o_hrx_tkeep (hrx_tkeep),
      .o_hrx_tlast (hrx_tlast),
      .o_hrx_tuser (hrx_tuser),
      .o_evt       (evt),
      .o_class_evt (class_evt),
      .o_stat      (stat)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_NS / 2) clk = ~clk;
  end

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    timebus.rc.ns <= timebus.rc.ns + NS_W'(CLK_NS);
  end

  // ===========================================================================
  // Reference records
  // ===========================================================================

  typedef struct {
    int           serial;
    int           lane;
    int           id;
    byte unsigned data[$];
    ferr_e        err;
    bit           sdu;
    bit           ended;
    bit           decided;
    int           dest;
    int           tc;
    bit           drop;
    bit           late;
    int           dec_at;
    bit           latest;
    bit           must_keep;
    int           free_at_dec;
    int           bytes_at_dec;
    bit           accepted;
    longint       accepted_at;
    int           copies_left;
    byte unsigned host_got[$];
  } frame_t;

  frame_t frames        [int];
  int     plan_q        [  NUM_BPORTS] [$];
  int     cur_serial    [  NUM_BPORTS];
  int     id_owner      [int];
  int     dec_q         [           $];
  int     expect_q      [NUM_QUEUES+1] [$];
  int     next_serial;
  int     errors;
  int     delivered;
  int     skipped;
  int     missing       [  NUM_BPORTS];
  int     drops_seen    [  NUM_BPORTS];
  int     nocell_seen;
  int     max_first;
  int     sent_frames;
  int     delivered_port[  NUM_BPORTS];
  int     limit_test;
  int     runt_test;
  int     runt_close;
  int     bank_lag;
  int     runt_waits;
  int     two_records;
  bit     dec_hold;
  int     runt_meets;
  int     line_rate;
  int     reset_at;
  int     latest_seen;
  bit     reserve_done;
  bit     rsv_raise;
  int     raise_at;
  int     raise_refused;
  int     raise_kept;
  bit     reserve_all;
  int     all_done;
  bit     sof_storm;
  int     eg_gap_max;
  int     short_cycles;
  int     rsv_peak       [NUM_QUEUES+1];

  function automatic int qof(int port, int tc);
    return (port == HOST_PORT) ? HOST_QUEUE : port * NUM_TC + tc;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("%%Error: tb_qm: cycle %0d: %s", cycle, msg);
  endfunction

  // Frame bytes with the serial at bytes 6 to 9
  function automatic int new_frame(int lane, int len, int dest, int tc, bit drop, ferr_e err,
                                   bit late);
    frame_t f;
    f.serial      = next_serial++;
    f.lane        = lane;
    f.id          = -1;
    f.err         = err;
    f.ended       = 1'b0;
    f.decided     = 1'b0;
    f.dest        = dest;
    f.tc          = tc;
    f.drop        = drop;
    f.late        = late;
    f.dec_at      = 64;
    f.latest      = 1'b0;
    f.must_keep   = 1'b0;
    f.free_at_dec = -1;
    f.bytes_at_dec = 0;
    f.accepted    = 1'b0;
    f.accepted_at = 0;
    f.copies_left = 0;
    for (int i = 0; i < len; i++) begin
      f.data.push_back(8'($urandom));
    end
    for (int i = 0; i < 4; i++) begin
      f.data[SERIAL_AT+i] = 8'(f.serial >> (8 * i));
    end
    frames[f.serial] = f;
    return f.serial;
  endfunction

  function automatic int serial_of(byte unsigned b[$]);
    int s;
    s = 0;
    for (int i = 0; i < 4; i++) begin
      s = s | (int'(b[SERIAL_AT+i]) << (8 * i));
    end
    return s;
  endfunction

  // ===========================================================================
  // Ingress monitor: bytes written per frame, frame ids and decision points
  // ===========================================================================

  int lane_bytes[NUM_BPORTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < NUM_BPORTS; l++) begin
        rx_beat_t b;
        b = (l == HOST_PORT) ? host_beat : rx_beat[l];

        if (frame_id[l].valid) begin
          int s;
          s = cur_serial[l];
          if (id_owner.exists(int'(frame_id[l].id))) begin
            fail($sformatf(
                 "id %0d reused while frame %0d holds it",
                 frame_id[l].id,
                 id_owner[int'(frame_id[l].id)]
                 ));
          end
          id_owner[int'(frame_id[l].id)] = s;
          frames[s].id = int'(frame_id[l].id);
        end

        if (b.valid) begin
          if (b.sof) begin
            if (plan_q[l].size() == 0) begin
              fail($sformatf("lane %0d sof without a planned frame", l));
            end else begin
              cur_serial[l] = plan_q[l].pop_front();
            end
            lane_bytes[l] = 0;
            if (l == HOST_PORT) begin
              frames[cur_serial[l]].host_got.delete();
            end
          end
          if (l == HOST_PORT) begin
            frames[cur_serial[l]].host_got.push_back(b.data[7:0]);
            if (b.hi_valid) begin
              frames[cur_serial[l]].host_got.push_back(b.data[15:8]);
            end
          end
          lane_bytes[l] += b.hi_valid ? 2 : 1;
          if (b.eof) begin
            frames[cur_serial[l]].ended = 1'b1;
            frames[cur_serial[l]].err = ((b.err == FERR_NONE) && sdu_err[l]) ? FERR_JABBER : b.err;
            if (l == HOST_PORT) begin
              check_host_frame(cur_serial[l]);
            end
          end
          // A frame that ends short of 64 bytes takes no decision
          if (!frames[cur_serial[l]].decided &&
              ((b.eof) || (!frames[cur_serial[l]].late &&
                           lane_bytes[l] >= frames[cur_serial[l]].dec_at))) begin
            frames[cur_serial[l]].decided = 1'b1;
            if (lane_bytes[l] >= MIN_FRAME || !b.eof) begin
              dec_q.push_back(cur_serial[l]);
            end else begin
              // A runt's cell goes back to its writer and may soon hold
              // another frame
              frames[cur_serial[l]].accepted    = 1'b1;
              frames[cur_serial[l]].accepted_at = cycle;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Decision stream
  // ===========================================================================

  always @(negedge clk) begin
    if (!rst_n) begin
      dec <= '0;
    end else if (!dec.valid && !dec_hold && dec_q.size() != 0) begin
      frame_t f;
      dec_t   d;
      f         = frames[dec_q[0]];
      d         = '0;
      d.valid   = 1'b1;
      d.id      = CELL_W'(f.id);
      d.in_port = PORT_W'(f.lane);
      d.dest    = NUM_BPORTS'(f.dest);
      d.tc      = TC_W'(f.tc);
      d.drop    = f.drop ? DROP_RX_ERR : DROP_NONE;
      d.tag     = 8'(f.serial);
      dec <= d;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec.valid && dec_ready) begin
      int s;
      s = dec_q.pop_front();
      frames[s].accepted    = 1'b1;
      frames[s].accepted_at = cycle;
      frames[s].bytes_at_dec = lane_bytes[frames[s].lane];
      if (!frames[s].drop) begin
        for (int p = 0; p < NUM_BPORTS; p++) begin
          if (frames[s].dest[p]) begin
            expect_q[qof(p, frames[s].tc)].push_back(s);
            frames[s].copies_left++;
          end
        end
      end
      dec.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Reserves in force
  // ===========================================================================

  // The reserve that admission applies. It never exceeds the QCFG value, a
  // lower value applies at once, and a raise completes once the pool has room.
  function automatic int rsv_of(int q);
    return int'(u_dut.u_adm.reserve[q]);
  endfunction

  int rsv_prev[NUM_QUEUES+1];
  int written_prev[NUM_QUEUES+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rsv_prev[q]) begin
        rsv_prev[q]     = 0;
        written_prev[q] = 0;
      end
    end else begin
      foreach (rsv_prev[q]) begin
        if (rsv_of(q) > written_prev[q]) begin
          fail($sformatf("queue %0d reserve in force %0d above its QCFG value %0d", q, rsv_of(q),
                         written_prev[q]));
        end
        if (rsv_prev[q] > written_prev[q] && rsv_of(q) != written_prev[q]) begin
          fail($sformatf("queue %0d reserve lowered to %0d is in force at %0d", q, written_prev[q],
                         rsv_of(q)));
        end
        rsv_prev[q]     = rsv_of(q);
        written_prev[q] = int'(qcfg[q].reserve);
      end
    end
  end

  // Copies that fit the reserve in force with the charge of stage 2
  bit [NUM_BPORTS-1:0] within_rsv;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_adm.u_admit.s2_v_r) begin
      dec_t d;
      int   cells;
      d     = u_dut.u_adm.u_admit.s2_r;
      cells = (int'(port_cfg[d.in_port].max_len) + 63) / 64;
      for (int p = 0; p < NUM_BPORTS; p++) begin
        int q;
        q = qof(p, int'(d.tc));
        within_rsv[p] = int'(u_dut.u_adm.charge_r[q]) + cells <= rsv_of(q) &&
                        int'(u_dut.u_adm.charge_r[q]) + cells <= int'(qcfg[q].limit);
      end
    end
  end

  // ===========================================================================
  // Refused copies, as reported by the drop counter pulses of the decision
  // ===========================================================================

  int refused[NUM_BPORTS];
  int refused_class[NUM_PORTS][NUM_TC];
  int class_drops[NUM_PORTS][NUM_TC];
  class_evt_t [NUM_PORTS-1:0] class_evt;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_adm.u_admit.s3_v_r) begin
      int s;
      if (!id_owner.exists(int'(u_dut.u_adm.u_admit.s3_r.id))) begin
        fail("decision committed for an unknown frame id");
      end else begin
        s = id_owner[int'(u_dut.u_adm.u_admit.s3_r.id)];
        for (int p = 0; p < NUM_BPORTS; p++) begin
          if (u_dut.u_adm.u_admit.drop_r[p]) begin
            int q;
            q = qof(p, frames[s].tc);
            refused[p]++;
            if (p < NUM_PORTS) refused_class[p][frames[s].tc]++;
            if (frames[s].tc == 7 && rsv_queue >= 0 && !rsv_raise) begin
              fail($sformatf("scheduled frame %0d refused on port %0d", s, p));
            end
            if (rsv_raise && frames[s].tc == 7) begin
              raise_refused++;
              if (within_rsv[p]) begin
                fail($sformatf("scheduled frame %0d refused on port %0d within the reserve in force",
                               s, p));
              end
            end
            if (frames[s].must_keep) begin
              fail($sformatf("scheduled frame %0d refused on port %0d within its reserve", s, p));
            end

            frames[s].copies_left--;
            foreach (expect_q[q][i]) begin
              if (expect_q[q][i] == s) begin
                expect_q[q].delete(i);
                break;
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Staged words and bank waits of the lagging writer
  // ===========================================================================

  localparam int LAG_LANE = 7;

  int lag_stage_max;
  int lag_wait_max;
  int lag_wait_sum;
  int lag_grants;

  always @(posedge clk) begin
    if (rst_n && int'(u_dut.g_wr[LAG_LANE].u_wr.u_stage.cnt_r) > lag_stage_max) begin
      lag_stage_max = int'(u_dut.g_wr[LAG_LANE].u_wr.u_stage.cnt_r);
    end
  end

  // In case bank_lag each bank takes a request of the lagging writer only
  // after it has been shown lag_hold cycles, as if every access met a queue
  // of other requests, and then arbitrates it as usual
  int lag_hold;
  int lag_shown[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lag
    logic shown;

    assign shown = u_dut.g_bank[b].u_bank.i_req[LAG_LANE].valid &&
        (u_dut.g_bank[b].u_bank.i_req[LAG_LANE].bank == BANK_W'(b));

    always @(posedge clk) begin
      if (rst_n && u_dut.bank_gnt[b][LAG_LANE]) begin
        lag_grants++;
        lag_wait_sum += lag_shown[b];
        if (lag_shown[b] > lag_wait_max) begin
          lag_wait_max = lag_shown[b];
        end
      end
      if (!rst_n || !shown || u_dut.bank_gnt[b][LAG_LANE]) begin
        lag_shown[b] = 0;
      end else begin
        lag_shown[b]++;
      end
    end

    initial begin
      wait (bank_lag != 0);
      force u_dut.g_bank[b].u_bank.req[LAG_LANE] = shown && (lag_shown[b] >= lag_hold);
    end
  end

  // ===========================================================================
  // Longest bank wait
  // ===========================================================================

  int max_wait;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wait
    always @(posedge clk) begin
      for (int r = 0; r < 2 * NUM_BPORTS; r++) begin
        if (int'(u_dut.g_bank[b].u_bank.wait_r[r]) > max_wait) begin
          max_wait = int'(u_dut.g_bank[b].u_bank.wait_r[r]);
        end
      end
    end
  end

  // ===========================================================================
  // Pops against next-frame reads
  // ===========================================================================

  // A pop of one class in the cycle that reads another class's next entry, or
  // while that read waits, would hand the entry to the wrong queue. The
  // figures show how close the run came.
  int pop_gap_min;
  int read_pop_min;
  int read_wait_max;
  int pop_near;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_popgap
    longint last_pop;
    longint last_read;
    int     wait_len;

    always @(posedge clk) begin
      if (!rst_n) begin
        last_pop  = -1;
        last_read = -1;
        wait_len  = 0;
      end else begin
        if (u_dut.u_adm.nx_pend_r[p] && !u_dut.u_adm.nx_rd[p]) begin
          wait_len++;
          if (wait_len > read_wait_max) begin
            read_wait_max = wait_len;
          end
        end else begin
          wait_len = 0;
        end
        if (u_dut.pop[p]) begin
          if (last_pop >= 0 && int'(cycle - last_pop) < pop_gap_min) begin
            pop_gap_min = int'(cycle - last_pop);
          end
          if (u_dut.u_adm.nx_pend_r[p]) begin
            pop_near++;
          end else if (last_read >= 0 && int'(cycle - last_read) < read_pop_min) begin
            read_pop_min = int'(cycle - last_read);
          end
          last_pop = cycle;
        end
        if (u_dut.u_adm.nx_rd[p]) begin
          last_read = cycle;
        end
      end
    end
  end

  // ===========================================================================
  // Pre-allocated cells at every MAC start of frame
  // ===========================================================================

  int short_sof;

  for (genvar l = 0; l < NUM_PORTS; l++) begin : g_spare
    always @(posedge clk) begin
      if (rst_n && rx_beat[l].valid && rx_beat[l].sof &&
          $countones(u_dut.g_wr[l].u_wr.u_store.spare_ok_r) < SPARE_CELLS) begin
        short_sof++;
        if (!u_dut.g_wr[l].u_wr.u_store.spare_ok_r[0]) begin
          fail($sformatf("lane %0d: start of frame with no spare cell", l));
        end
      end
    end
  end

  // ===========================================================================
  // Charges beyond the reserves against the shared pool
  // ===========================================================================

  int pool_peak;
  int pool_size;
  int pool_excess;

  always @(posedge clk) begin
    if (rst_n) begin
      int over;
      int reserves;
      over     = 0;
      reserves = 0;
      for (int q = 0; q <= NUM_QUEUES; q++) begin
        reserves += rsv_of(q);
        if (int'(u_dut.u_adm.charge_r[q]) > rsv_of(q)) begin
          over += int'(u_dut.u_adm.charge_r[q]) - rsv_of(q);
        end
      end
      pool_size = NUM_CELLS - PART_CELLS - reserves;
      if (over > pool_peak) begin
        pool_peak = over;
      end
      if (over - pool_size > pool_excess) begin
        if (pool_excess == 0) begin
          fail($sformatf("%0d cells charged beyond the reserves, the shared pool holds %0d",
                         over, pool_size));
        end
        pool_excess = over - pool_size;
      end
    end
  end

  // ===========================================================================
  // Free list against the unused reserves
  // ===========================================================================

  // The free list must hold every reserve cell not yet charged, whatever the
  // best-effort load, or a scheduled frame could find no cell
  always @(posedge clk) begin
    if (rst_n && ready) begin
      int unused;
      int reserves;
      unused   = 0;
      reserves = 0;
      for (int q = 0; q <= NUM_QUEUES; q++) begin
        reserves += rsv_of(q);
        if (int'(u_dut.u_adm.charge_r[q]) < rsv_of(q)) begin
          unused += rsv_of(q) - int'(u_dut.u_adm.charge_r[q]);
        end
        if (int'(u_dut.u_adm.charge_r[q]) > rsv_peak[q]) begin
          rsv_peak[q] = int'(u_dut.u_adm.charge_r[q]);
        end
      end
      if (reserves <= NUM_CELLS - PART_CELLS && int'(u_dut.u_free.o_free_count) < unused) begin
        short_cycles++;
        if (short_cycles == 1) begin
          fail($sformatf("%0d free cells for %0d unused reserve cells", u_dut.u_free.o_free_count,
                         unused));
        end
      end
    end
  end

  // ===========================================================================
  // Admission rule, cycle by cycle
  // ===========================================================================

  // The free count and each copy's outcome are worked out from the rule of
  // the admission section: queue charges and reserves in force of six cycles
  // back plus every draw and raise step queued since, held cells of two
  // cycles back, and Q of the cycle before.
  localparam int RULE_DEPTH = 16;

  int     rule_over      [RULE_DEPTH];
  int     rule_draw      [RULE_DEPTH];
  int     rule_charge    [NUM_QUEUES+1];
  int     rule_rsv       [NUM_QUEUES+1];
  dec_t   rule_dec       [RULE_DEPTH];
  bit     rule_dec_v     [RULE_DEPTH];
  int     rule_next_draw;
  longint rule_draw_at;
  int     rule_checked;
  int     rule_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rule_over[i]) begin
        rule_over[i]  = 0;
        rule_draw[i]  = 0;
        rule_dec_v[i] = 1'b0;
      end
      foreach (rule_charge[q]) begin
        rule_charge[q] = 0;
        rule_rsv[q]    = 0;
      end
      rule_draw_at = -1;
    end else begin
      int slot;
      int over;
      slot = int'(cycle % RULE_DEPTH);

      // A raise step of the cycle before takes from the pool what the queue
      // did not already hold beyond its reserve
      foreach (rule_rsv[q]) begin
        if (rsv_of(q) > rule_rsv[q]) begin
          int held;
          held = (rule_charge[q] > rule_rsv[q]) ? rule_charge[q] : rule_rsv[q];
          if (rsv_of(q) > held) begin
            rule_draw[(slot+RULE_DEPTH-1)%RULE_DEPTH] += rsv_of(q) - held;
          end
        end
      end

      // Admission of a decision taken two cycles ago
      rule_dec_v[slot] = 1'b0;
      if (rule_dec_v[(slot+RULE_DEPTH-2)%RULE_DEPTH]) begin
        dec_t d;
        int   free;
        int   cells;
        int   k;
        int   draw;
        bit [NUM_BPORTS-1:0] admit;
        d     = rule_dec[(slot+RULE_DEPTH-2)%RULE_DEPTH];
        free  = NUM_CELLS - PART_CELLS - rule_over[(slot+RULE_DEPTH-6)%RULE_DEPTH];
        for (int i = 1; i <= 6; i++) begin
          free -= rule_draw[(slot+RULE_DEPTH-i)%RULE_DEPTH];
        end
        if (free < 0) begin
          free = 0;
        end
        cells = (int'(port_cfg[d.in_port].max_len) + 63) / 64;
        k     = 0;
        draw  = 0;
        admit = '0;
        for (int p = 0; p < NUM_BPORTS; p++) begin
          if (d.dest[p] && d.drop == DROP_NONE) begin
            int q;
            int rsv;
            int need;
            bit fit;
            q    = qof(p, int'(d.tc));
            rsv  = rule_rsv[q];
            need = ((rule_charge[q] + cells > rsv) ? rule_charge[q] + cells - rsv : 0) -
                   ((rule_charge[q] > rsv) ? rule_charge[q] - rsv : 0);
            // A copy within its reserve with the charge of cycle c draws nothing
            fit  = int'(u_dut.u_adm.charge_r[q]) + cells <= rsv_of(q) &&
                   int'(u_dut.u_adm.charge_r[q]) + cells <= int'(qcfg[q].limit);
            if (fit) begin
              need = 0;
            end
            if (fit || rule_charge[q] + cells <= int'(qcfg[q].limit)) begin
              if (need == 0 || k * cells + need <= free) begin
                admit[p] = 1'b1;
                draw += need;
              end
              if (need != 0) begin
                k++;
              end
            end
          end
        end
        rule_checked++;
        if (id_owner.exists(int'(d.id))) begin
          frames[id_owner[int'(d.id)]].free_at_dec = free;
        end
        if (!u_dut.u_adm.u_admit.s2_v_r || int'(u_dut.u_adm.u_admit.s2_avail_r) != free ||
            u_dut.u_adm.u_admit.s2_admit != admit) begin
          rule_errors++;
          if (rule_errors <= 5) begin
            fail($sformatf("admission of id %0d: %0d free and copies %03h, the rule gives %0d and %03h",
                           d.id, u_dut.u_adm.u_admit.s2_avail_r, u_dut.u_adm.u_admit.s2_admit, free, admit));
          end
        end
        rule_next_draw = draw;
        rule_draw_at   = cycle + 1;
      end

      // State at the start of this cycle
      over = 0;
      foreach (rule_charge[q]) begin
        rule_charge[q] = int'(u_dut.u_adm.charge_r[q]);
        rule_rsv[q]    = rsv_of(q);
        over += (rule_charge[q] > rule_rsv[q]) ? rule_charge[q] : rule_rsv[q];
      end
      rule_over[slot] = over;
      rule_draw[slot] = (rule_draw_at == cycle) ? rule_next_draw : 0;
      if (dec.valid && dec_ready) begin
        rule_dec[slot]   = dec;
        rule_dec_v[slot] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Buffer status against the queue model
  // ===========================================================================

  // After a quiet spell every admitted copy has ended, none is being read and
  // the link walker is idle, so each queue is charged the cells of its frames
  // and the pool has the rest. A queue that holds an errored frame is not compared, and neither is
  // the free count then. Dropped frames go back to the free list a cell at a
  // time, so the free count is compared only once the free list holds every
  // cell outside the queued frames.
  localparam int STAT_QUIET = 64;

  int stat_quiet;
  int stat_checks;
  int stat_free_checks;
  int stat_errors;

  function automatic void check_stat();
    int  over;
    int  reserves;
    int  free;
    int  stored;
    bit  exact;
    bit  counted[int];
    over     = 0;
    reserves = 0;
    stored   = 0;
    exact    = 1'b1;
    for (int q = 0; q <= NUM_QUEUES; q++) begin
      int want;
      bit known;
      want  = 0;
      known = 1'b1;
      foreach (expect_q[q][i]) begin
        int s;
        s = expect_q[q][i];
        if (!frames[s].ended || frames[s].err != FERR_NONE) begin
          known = 1'b0;
        end
        want += (frames[s].data.size() + 63) / 64;
        if (!counted.exists(s)) begin
          counted[s] = 1'b1;
          stored += (frames[s].data.size() + 63) / 64;
        end
      end
      reserves += rsv_of(q);
      if (!known) begin
        exact = 1'b0;
        continue;
      end
      if (want > rsv_of(q)) begin
        over += want - rsv_of(q);
      end
      if (int'(stat.depth[q]) != want) begin
        stat_errors++;
        if (stat_errors <= 5) begin
          fail($sformatf("queue %0d depth %0d, the model gives %0d", q, stat.depth[q], want));
        end
      end
    end
    free = NUM_CELLS - PART_CELLS - reserves - over;
    if (free < 0) begin
      free = 0;
    end
    if (exact && int'(u_dut.u_free.o_free_count) == NUM_CELLS - PART_CELLS - stored) begin
      stat_free_checks++;
      if (int'(stat.free) != free) begin
        stat_errors++;
        if (stat_errors <= 5) begin
          fail($sformatf("free count %0d, the model gives %0d", stat.free, free));
        end
      end
    end
    stat_checks++;
  endfunction

  always @(posedge clk) begin
    bit busy;
    // A walked chain stays charged until the walker has returned it
    busy = !rst_n || !ready || dec.valid || host_beat.valid || hrx_tvalid || (dec_q.size() != 0) ||
           u_dut.u_link.act_r || (u_dut.u_link.count_r != 0);
    for (int p = 0; p < NUM_BPORTS; p++) begin
      busy = busy || u_dut.job[p].valid;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      busy = busy || rx_beat[p].valid || eg_word[p].valid || grant[p].valid;
    end
    stat_quiet = busy ? 0 : stat_quiet + 1;
    if (stat_quiet == STAT_QUIET) begin
      check_stat();
    end
  end

  // ===========================================================================
  // Drop counters
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_BPORTS; p++) begin
        if (evt[p].drop_no_cell) begin
          drops_seen[p]++;
        end
      end
      for (int p = 0; p < NUM_BPORTS; p++) begin
        if (u_dut.nocell[p]) begin
          nocell_seen++;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_TC; c++) begin
          if (class_evt[p].drop[c]) class_drops[p][c]++;
          if (class_evt[p].tx_frame[c]) fail("transmit class event from the buffer");
        end
      end
    end
  end

  // ===========================================================================
  // MAC ingress drivers
  // ===========================================================================

  rx_beat_t  drv_beat [NUM_PORTS];
  rx_stamp_t drv_stamp[NUM_PORTS];
  bit        drv_sdu  [NUM_PORTS];

  always_comb begin
    sdu_err = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rx_beat[p]  = drv_beat[p];
      rx_stamp[p] = drv_stamp[p];
      sdu_err[p]  = drv_sdu[p];
    end
  end

  task automatic send_beats(int p, int s);
    int len;
    len = frames[s].data.size();
    for (int i = 0; i < len; i += 2) begin
      rx_beat_t b;
      b            = '0;
      b.valid      = 1'b1;
      b.sof        = (i == 0);
      b.eof        = (i + 2 >= len);
      b.hi_valid   = (i + 1 < len);
      b.data       = {(i + 1 < len) ? frames[s].data[i+1] : 8'h00, frames[s].data[i]};
      // Half of the errored frames end through the maximum SDU input instead
      b.err        = (b.eof && !frames[s].sdu) ? frames[s].err : FERR_NONE;
      drv_sdu[p]   = b.eof && frames[s].sdu;
      drv_beat[p]  = b;
      drv_stamp[p] = '0;
      if (i == 0) begin
        drv_stamp[p].valid  = 1'b1;
        drv_stamp[p].rc.ns  = NS_W'(cycle);
        drv_stamp[p].rr_acc = RR_ACC_W'(s);
      end
      @(negedge clk);
    end
    drv_beat[p]  = '0;
    drv_stamp[p] = '0;
    drv_sdu[p]   = 1'b0;
  endtask

  // ===========================================================================
  // Host ingress driver
  // ===========================================================================

  // Host bytes as the adapter must emit them, padded to 60 bytes and
  // followed by the FCS
  // A frame over MAX_FRAME - 4 data bytes is cut there, and its FCS is the
  // CRC register left uninverted, so it is always bad
  function automatic void host_wire(int s);
    logic [31:0] crc;
    bit          cut;
    cut = frames[s].data.size() > MAX_FRAME - 4;
    while (frames[s].data.size() > MAX_FRAME - 4) begin
      void'(frames[s].data.pop_back());
    end
    while (frames[s].data.size() < MIN_FRAME - 4) begin
      frames[s].data.push_back(8'h00);
    end
    crc = 32'hFFFF_FFFF;
    foreach (frames[s].data[i]) begin
      for (int b = 0; b < 8; b++) begin
        crc = (crc[0] ^ frames[s].data[i][b]) ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    if (!cut) crc = ~crc;
    for (int i = 0; i < 4; i++) begin
      frames[s].data.push_back(crc[8*i+:8]);
    end
  endfunction

  function automatic void check_host_frame(int s);
    if (frames[s].host_got.size() != frames[s].data.size()) begin
      fail($sformatf(
           "host frame %0d left the adapter with %0d bytes, expected %0d",
           s,
           frames[s].host_got.size(),
           frames[s].data.size()
           ));
    end
    foreach (frames[s].host_got[i]) begin
      if (i < frames[s].data.size() && frames[s].host_got[i] != frames[s].data[i]) begin
        fail($sformatf(
             "host frame %0d byte %0d left the adapter as %02x, expected %02x",
             s,
             i,
             frames[s].host_got[i],
             frames[s].data[i]
             ));
        break;
      end
    end
  endfunction

  // The bytes are copied before the frame is offered, and the record then
  // holds the bytes expected from the adapter. With more set, tvalid stays
  // high into the first beat of the next frame. Clearing it here and setting
  // it again in the next call, in the same time step, left it low in the
  // simulator, and that first beat was lost.
  task automatic send_host(int s, bit more = 1'b0);
    int           len;
    htx_user_t    u;
    byte unsigned sent[$];
    sent = frames[s].data;
    len  = sent.size();
    host_wire(s);
    u = '0;
    u.lookup = 1'b1;
    for (int i = 0; i < len; i += 4) begin
      htx_tvalid <= 1'b1;
      htx_tdata <= {
        (i + 3 < len) ? sent[i+3] : 8'h00,
        (i + 2 < len) ? sent[i+2] : 8'h00,
        (i + 1 < len) ? sent[i+1] : 8'h00,
        sent[i]
      };
      htx_tkeep <= (i + 4 <= len) ? 4'hF : 4'((1 << (len - i)) - 1);
      htx_tlast <= (i + 4 >= len);
      htx_tuser <= u;
      // The host may pause in mid-frame
      if (host_b2b == 0 && int'($urandom_range(0, 99)) < 3) begin
        htx_tvalid <= 1'b0;
        repeat (int'($urandom_range(1, 60))) @(negedge clk);
        htx_tvalid <= 1'b1;
      end
      do begin
        @(posedge clk);
      end while (!htx_tready);
      @(negedge clk);
    end
    if (!more) begin
      htx_tvalid <= 1'b0;
      htx_tlast  <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function automatic int pick_dest(int lane, int mode_mcast);
    int d;
    if (lock_step != 0 && mode_mcast != 0) begin
      return ((1 << NUM_BPORTS) - 1) & ~(1 << lane);
    end
    if (lock_step != 0) begin
      if (lane == HOST_PORT) begin
        return 1;
      end else if (lane == NUM_PORTS - 1) begin
        return 1 << HOST_PORT;
      end else begin
        return 1 << (lane + 1);
      end
    end
    if (be_queue_port >= 0) begin
      return (lane == be_queue_port) ? (1 << (be_queue_port + 1)) : (1 << be_queue_port);
    end
    if (mode_mcast != 0) begin
      do begin
        d = int'($urandom) & ((1 << NUM_BPORTS) - 1);
        d = d & ~(1 << lane);
      end while (d == 0);
      return d;
    end
    do begin
      d = int'($urandom_range(0, NUM_BPORTS - 1));
    end while (d == lane);
    return 1 << d;
  endfunction

  // Scheduled frames into the reserved class of the congested port, sent once
  // best-effort traffic has filled the shared pool
  task automatic reserve_traffic();
    if (rsv_raise) begin
      raise_reserve();
    end
    while (cycle < 20000) begin
      @(negedge clk);
    end
    for (int n = 0; n < (rsv_raise ? 24 : 12); n++) begin
      int s;
      // Second batch once the congested port sends again
      while (n >= 12 && cycle < 62000) begin
        @(negedge clk);
      end
      s = new_frame(0, 1000, 1 << 1, 7, 1'b0, FERR_NONE, 1'b0);
      // Decisions at byte 64, at byte 182 and at the latest byte
      if (n % 3 == 1) begin
        frames[s].dec_at = 182;
      end else if (n % 3 == 2) begin
        frames[s].dec_at = LATE_DEC_BYTE;
        frames[s].latest = !rsv_raise;
      end
      plan_q[0].push_back(s);
      sent_frames++;
      send_beats(0, s);
      repeat (10) @(negedge clk);
    end
    reserve_done = 1'b1;
  endtask

  // The reserve of the scheduled class is raised from 0 while the pool has
  // no free cell. It must not be in force at once, and it must be complete
  // once the congested port has drained.
  task automatic raise_reserve();
    int low;
    while (cycle < 19000) begin
      @(negedge clk);
    end
    if (stat.free != 0) begin
      fail($sformatf("pool holds %0d free cells at the raise, not 0", stat.free));
    end
    qcfg[rsv_queue].reserve = 12'(rsv_cells);
    raise_at = int'(cycle);
    low = 0;
    repeat (200) begin
      @(negedge clk);
      if (rsv_of(rsv_queue) < rsv_cells) begin
        low++;
      end
    end
    $display("tb_qm: reserve raised to %0d at cycle %0d, %0d in force 200 cycles later", rsv_cells,
             raise_at, rsv_of(rsv_queue));
    if (low == 0) begin
      fail("reserve raised under a full pool was in force at once");
    end
    fork
      begin
        while (rsv_of(rsv_queue) < rsv_cells) begin
          @(negedge clk);
        end
        $display("tb_qm: reserve of %0d in force at cycle %0d", rsv_cells, cycle);
      end
    join_none
  endtask

  // Minimum frames from a port whose MAX_LEN charges one cell, which take the
  // shared pool down to exactly zero free cells behind the long frames
  task automatic pool_fill_traffic(int lane);
    while (cycle < 15000) begin
      @(negedge clk);
    end
    while (!reserve_done) begin
      int s;
      s = new_frame(lane, 64, 1 << 1, 0, 1'b0, FERR_NONE, 1'b0);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (10) @(negedge clk);
    end
  endtask

  // Every MAC lane fills the pool with best effort, then the reserve of class
  // 7 on the next port with three full frames, each followed by a best-effort
  // frame decided only at its end, so that every lane holds undecided cells
  // while the reserves fill. The fourth scheduled frame finds its reserve
  // used up and an empty pool, and is refused.
  localparam int ALL_RESERVE = 72;

  task automatic all_mac_traffic(int lane);
    int to;
    to = (lane + 1) % NUM_PORTS;
    while (int'(u_dut.u_adm.avail) >= 24 && cycle < 40000) begin
      int s;
      s = new_frame(lane, 1518, 1 << to, 0, 1'b0, FERR_NONE, 1'b0);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (10) @(negedge clk);
    end
    while (u_dut.u_adm.avail != 0 && cycle < 45000) begin
      @(negedge clk);
    end
    for (int n = 0; n < 4; n++) begin
      int s;
      s = new_frame(lane, 1536, 1 << to, 7, 1'b0, FERR_NONE, 1'b0);
      frames[s].must_keep = (n < 3);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (10) @(negedge clk);
      s = new_frame(lane, 300, 1 << ((lane + 2) % NUM_PORTS), 0, 1'b0, FERR_NONE, 1'b1);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (10) @(negedge clk);
    end
    all_done++;
  endtask

  // Host frames of one cell, decided at their end, that take the pool to
  // exactly zero free cells and keep one undecided cell on the host lane
  task automatic all_host_traffic();
    while (all_done < NUM_PORTS) begin
      int s;
      s = new_frame(HOST_PORT, 60, 1 << 3, 0, 1'b0, FERR_NONE, 1'b1);
      plan_q[HOST_PORT].push_back(s);
      sent_frames++;
      send_host(s);
      repeat (20) @(negedge clk);
    end
  endtask

  // Broadcast frames with a bad FCS queue up at blocked ports, whose readers
  // then skip them back to back, each with a start record read. Meanwhile
  // every lane starts runts and short frames at the minimum gap, whose start
  // records must still be written in time.
  task automatic sof_storm_traffic(int lane);
    int bcast;
    bcast = ((1 << NUM_PORTS) - 1) & ~(1 << lane);
    for (int n = 0; n < 25; n++) begin
      int s;
      s = new_frame(lane, 64, bcast, 0, 1'b0, FERR_FCS, 1'b0);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (3) @(negedge clk);
    end
    while (cycle < block_until - 10) begin
      @(negedge clk);
    end
    for (int n = 0; n < 60; n++) begin
      int s;
      s = new_frame(lane, 12 + 2 * (n % 10), 0, 0, 1'b1, FERR_FCS, 1'b0);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (3) @(negedge clk);
      s = new_frame(lane, 64, 1 << ((lane + 1 + n) % NUM_PORTS), 0, 1'b0, FERR_NONE, 1'b0);
      if (frames[s].dest == (1 << lane)) begin
        frames[s].dest = 1 << ((lane + 2) % NUM_PORTS);
      end
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
      repeat (3) @(negedge clk);
    end
  endtask

  // Runt after a frame whose decision is held. The decision is released at
  // a sweep of eight offsets around the runt's last beat, so that in some
  // pairs it reaches the writer in the cycle in which the runt ends, and
  // both free a chain in that cycle.
  task automatic runt_late_traffic();
    for (int n = 0; n < 48; n++) begin
      int frame;
      int runt;
      int beats;
      frame = new_frame(0, 100, 1 << (1 + n % 7), 0, n < 24, FERR_NONE, 1'b1);
      runt  = new_frame(0, 12 + 2 * (n % 20), 0, 0, 1'b1, FERR_FCS, 1'b0);
      beats = 6 + n % 20;
      frames[runt].sdu = 1'b0;
      plan_q[0].push_back(frame);
      plan_q[0].push_back(runt);
      sent_frames += 2;
      dec_hold = 1'b1;
      send_beats(0, frame);
      repeat (8) @(negedge clk);
      fork
        send_beats(0, runt);
        begin
          repeat ((beats + n % 8 > 8) ? beats + n % 8 - 8 : 0) @(negedge clk);
          dec_hold = 1'b0;
        end
      join
      dec_hold = 1'b0;
      repeat (40) @(negedge clk);
    end
  endtask

  // Cycles in which a late decision and a runt's end both free a chain
  always @(posedge clk) begin
    if (rst_n && u_dut.g_wr[0].u_wr.note_old && !u_dut.g_wr[0].u_wr.i_note.keep &&
        u_dut.g_wr[0].u_wr.beat_v && u_dut.g_wr[0].u_wr.i_beat.eof &&
        u_dut.g_wr[0].u_wr.busy_r &&
        int'(u_dut.g_wr[0].u_wr.len_r) + (u_dut.g_wr[0].u_wr.i_beat.hi_valid ? 2 : 1) < MIN_FRAME) begin
      runt_meets++;
    end
  end

  // Frames of 184 down to 64 bytes end in the same cycle on every MAC lane, so
  // their status records queue at the status RAM, and each is followed at the
  // minimum gap by a runt of one to six bytes. The longer frames are read
  // cut-through while they are received.
  task automatic runt_close_traffic(int lane);
    for (int n = 0; n < 48; n++) begin
      int frame;
      int runt;
      frame = new_frame(lane, 184 - 8 * (n % 16), 1 << ((lane + 1 + n % 7) % NUM_PORTS), 0, 1'b0,
                        FERR_NONE, 1'b0);
      runt  = new_frame(lane, 12, 0, 0, 1'b1, FERR_RUNT, 1'b0);
      while (frames[runt].data.size() > 1 + n % 6) begin
        void'(frames[runt].data.pop_back());
      end
      plan_q[lane].push_back(frame);
      plan_q[lane].push_back(runt);
      sent_frames += 2;
      send_beats(lane, frame);
      // One idle beat and the preamble
      repeat (2 + n % 2) @(negedge clk);
      send_beats(lane, runt);
      repeat (6) @(negedge clk);
    end
  endtask

  // Runt ends while the status of the frame before is still waiting
  for (genvar l = 0; l < NUM_PORTS; l++) begin : g_runt_wait
    always @(posedge clk) begin
      if (rst_n && u_dut.g_wr[l].u_wr.beat_v && u_dut.g_wr[l].u_wr.i_beat.eof &&
          u_dut.g_wr[l].u_wr.u_end.end_r &&
          !(u_dut.g_wr[l].u_wr.o_stat_req && u_dut.g_wr[l].u_wr.i_stat_gnt)) begin
        runt_waits++;
      end
    end
  end

  // The head of a dropped frame goes back to its store only once its status
  // is recorded (interface specification, section 4.6), whichever of the two
  // end records holds it
  localparam int WR_RETURNS = 3 * UNDECIDED_CELLS;

  for (genvar l = 0; l < NUM_BPORTS; l++) begin : g_head_back
    always @(posedge clk) begin
      if (rst_n) begin
        for (int r = 0; r < WR_RETURNS; r++) begin
          if (u_dut.g_wr[l].u_wr.ret_valid[r] &&
              ((u_dut.prog_end[l].active && u_dut.prog_end[l].id == u_dut.g_wr[l].u_wr.ret_id[r] &&
                !(u_dut.stat_req[l] && u_dut.stat_gnt[l])) ||
               (u_dut.g_wr[l].u_wr.u_end.next_r &&
                u_dut.g_wr[l].u_wr.u_end.next_id_r == u_dut.g_wr[l].u_wr.ret_id[r]))) begin
            fail($sformatf("port %0d: cell %0d back in the store before its status", l,
                           u_dut.g_wr[l].u_wr.ret_id[r]));
          end
        end
      end
    end
  end

  // Cycles in which a writer holds a second end record
  for (genvar l = 0; l < NUM_BPORTS; l++) begin : g_two_records
    always @(posedge clk) begin
      if (rst_n && u_dut.g_wr[l].u_wr.u_end.next_r) begin
        two_records++;
      end
    end
  end

  // Full-size frames from one port into a queue with a limit and then into a
  // queue that only has the shared pool left
  task automatic limit_traffic();
    for (int n = 0; n < 16; n++) begin
      int s;
      s = new_frame(0, 1536, (n < 8) ? (1 << 2) : (1 << 3), 0, 1'b0, FERR_NONE, 1'b0);
      plan_q[0].push_back(s);
      sent_frames++;
      send_beats(0, s);
      repeat (10) @(negedge clk);
    end
  endtask

  // Line-rate frames of 64 and 65 bytes on every lane at fixed start times.
  // A 65-byte frame with its 12-byte gap and preamble takes 42.5 cycles, so
  // start times alternate 42 and 43 cycles apart. Odd lanes start burst_skew
  // cycles late and the host burst_host cycles late, which lines the host
  // frame ends up with the MAC ones behind its adapter. Phase 1 alternates 64
  // and 65 bytes, phase 2 sends 65 bytes only, in phase 3 port 0 broadcasts
  // while the other lanes go on, which leaves a backlog at every egress port,
  // and phase 4 is 65 bytes only again.
  localparam int BURST_MIXED = 16;
  // 33 beats of a 65-byte frame and 10 cycles of gap and preamble
  localparam int BANK_LAG_PERIOD = 43;
  localparam int BURST_FULL = 40;
  localparam int BURST_BCAST = 6;
  localparam int BURST_AFTER = 80;

  task automatic burst_traffic(int lane);
    longint start;
    int     slot;
    start = cycle + 20 + ((lane % 2) * burst_skew) + ((lane == HOST_PORT) ? burst_host : 0);
    slot  = 0;
    for (int n = 0; n < BURST_MIXED + BURST_FULL + BURST_BCAST + BURST_AFTER; n++) begin
      int len;
      int dest;
      int s;
      bit bcast;
      bit late;
      bcast = (n >= BURST_MIXED + BURST_FULL) && (n < BURST_MIXED + BURST_FULL + BURST_BCAST);
      len   = (n < BURST_MIXED && ((n + lane) % 2) == 1) ? 64 : 65;
      // The host stream idles only while a frame waits for its start time
      while (cycle < start + longint'((85 * slot) / 2)) begin
        if (lane == HOST_PORT) begin
          htx_tvalid <= 1'b0;
          htx_tlast  <= 1'b0;
        end
        @(negedge clk);
      end
      slot++;
      dest = pick_dest(lane, int'(bcast && lane == 0));
      if (lane == HOST_PORT) begin
        len = len - 4;
      end
      late = (int'($urandom_range(0, 99)) < late_dec_pct);
      s    = new_frame(lane, len, dest, 0, 1'b0, FERR_NONE, late);
      plan_q[lane].push_back(s);
      sent_frames++;
      if (lane == HOST_PORT) begin
        send_host(s, 1'b1);
      end else begin
        send_beats(lane, s);
      end
    end
    if (lane == HOST_PORT) begin
      htx_tvalid <= 1'b0;
      htx_tlast  <= 1'b0;
    end
  endtask

  // Frames of 65 bytes with 10 cycles of gap on every MAC lane. Lane q starts
  // 8 * ((q - LAG_LANE) mod 4) - 1 cycles after lane LAG_LANE, so that each
  // word of every other lane asks for the bank that lane LAG_LANE's word of
  // the same word time needs one cycle ahead of it. Word 4 of a frame and
  // word 0 of the next lie in one bank.
  task automatic bank_lag_traffic(int lane);
    longint start;
    int     offset;
    offset = (lane == LAG_LANE) ? 0 : 8 * ((lane - LAG_LANE + 8) % 4) - 1;
    if (offset < 0) begin
      offset += 32;
    end
    start = cycle + 20 + longint'(offset);
    for (int n = 0; n < num_frames; n++) begin
      int s;
      while (cycle < start + longint'(BANK_LAG_PERIOD * n)) begin
        @(negedge clk);
      end
      s = new_frame(lane, 65, pick_dest(lane, int'(mcast_pct != 0)), 0, 1'b0, FERR_NONE, 1'b0);
      plan_q[lane].push_back(s);
      sent_frames++;
      send_beats(lane, s);
    end
  endtask

  // Host frames to port 0 with no idle cycle between tlast and the next
  // first beat
  task automatic host_b2b_frame(bit more);
    int len;
    int s;
    bit late;
    len = int'($urandom_range(60, 300));
    late = (len + 4 < 128 && int'($urandom_range(0, 99)) < late_dec_pct);
    s = new_frame(HOST_PORT, len, 1 << 0, int'($urandom_range(0, NUM_TC - 1)), 1'b0, FERR_NONE,
                  late);
    plan_q[HOST_PORT].push_back(s);
    sent_frames++;
    send_host(s, more);
  endtask

  task automatic lane_traffic(int lane, int count);
    if (burst != 0) begin
      burst_traffic(lane);
      return;
    end
    if ((test_name == "reserve" || rsv_raise) && lane == 0) begin
      reserve_traffic();
      return;
    end
    if ((test_name == "reserve" || rsv_raise) && lane == 2) begin
      pool_fill_traffic(lane);
      return;
    end
    if (limit_test != 0) begin
      if (lane == 0) begin
        limit_traffic();
      end
      return;
    end
    if (sof_storm) begin
      sof_storm_traffic(lane);
      return;
    end
    if (reserve_all) begin
      if (lane == HOST_PORT) begin
        all_host_traffic();
      end else begin
        all_mac_traffic(lane);
      end
      return;
    end
    if (runt_test != 0) begin
      if (lane == 0) begin
        runt_late_traffic();
      end
      return;
    end
    if (runt_close != 0) begin
      runt_close_traffic(lane);
      return;
    end
    if (bank_lag != 0) begin
      bank_lag_traffic(lane);
      return;
    end
    for (int n = 0; n < count; n++) begin
      int    len;
      int    s;
      int    tc;
      int    wire_len;
      ferr_e err;
      bit    late;
      bit    drop;
      bit    long_host;
      if (host_b2b != 0 && lane == HOST_PORT) begin
        host_b2b_frame(n + 1 < count);
        continue;
      end
      if (lock_step != 0) begin
        len = ((n % 2) == 0) ? 64 : 65;
      end else begin
        len = int'($urandom_range(min_len, max_len));
      end
      // A decision at the end fits the two pre-allocated cells only for frames
      // shorter than 128 bytes as stored, FCS included.
      wire_len = len;
      if (lane == HOST_PORT) begin
        len = len - 4;
      end
      // Frames past the longest are cut by the host adapter and dropped
      long_host = lane == HOST_PORT && host_long_pct > 0 &&
          int'($urandom_range(0, 99)) < host_long_pct;
      if (long_host) begin
        len = int'($urandom_range(MAX_FRAME - 3, MAX_FRAME + 100));
      end
      tc   = (be_queue_port >= 0) ? 0 : int'($urandom_range(0, NUM_TC - 1));
      err  = FERR_NONE;
      late = 1'b0;
      drop = long_host;
      // A decision comes at the end only for frames that end before their
      // decision point, and an error known by then drops the frame.
      if (lane != HOST_PORT && int'($urandom_range(0, 99)) < err_pct) begin
        err = FERR_FCS;
        if (len < 128 && int'($urandom_range(0, 1)) == 0) begin
          late = 1'b1;
          drop = 1'b1;
        end
      end else if (wire_len < 128 && int'($urandom_range(0, 99)) < late_dec_pct) begin
        // A long host frame passes its decision point long before its end
        late = !long_host;
      end
      s = new_frame(lane, len, pick_dest(lane, int'($urandom_range(0, 99)) < mcast_pct), tc, drop,
                    err, late);
      frames[s].sdu = (err != FERR_NONE) && (s % 2 == 1);
      plan_q[lane].push_back(s);
      sent_frames++;
      if (lane == HOST_PORT) begin
        send_host(s);
      end else begin
        send_beats(lane, s);
      end
      if (lock_step != 0) begin
        repeat (10) @(negedge clk);
      end else begin
        repeat (10 + int'($urandom_range(0, 20))) @(negedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Egress model: selection and word check per MAC port
  // ===========================================================================

  function automatic void check_frame(int port, int tc, byte unsigned got[$], ferr_e err, bit skip);
    int q;
    int s;
    q = qof(port, tc);
    if (skip) begin
      if (expect_q[q].size() == 0) begin
        fail($sformatf("port %0d tc %0d: skip with no frame expected", port, tc));
        return;
      end
      s = expect_q[q].pop_front();
      if (frames[s].err == FERR_NONE) begin
        fail($sformatf("port %0d: frame %0d skipped without an error", port, s));
      end
      skipped++;
      frames[s].copies_left--;
      return;
    end
    s = serial_of(got);
    if (!frames.exists(s)) begin
      fail($sformatf("port %0d: unknown frame serial %0d", port, s));
      return;
    end
    while (expect_q[q].size() != 0 && expect_q[q][0] != s) begin
      int x;
      x = expect_q[q].pop_front();
      frames[x].copies_left--;
      if (port == HOST_PORT && frames[x].err != FERR_NONE) begin
        skipped++;
      end else begin
        missing[port]++;
        fail($sformatf("port %0d: frame %0d passed over by frame %0d", port, x, s));
      end
    end
    if (expect_q[q].size() == 0) begin
      fail($sformatf("port %0d tc %0d: frame %0d not expected here", port, tc, s));
      return;
    end
    void'(expect_q[q].pop_front());
    frames[s].copies_left--;
    delivered++;
    delivered_port[port]++;
    if (err == FERR_NONE) begin
      if (frames[s].err != FERR_NONE) begin
        fail($sformatf("port %0d: frame %0d lost its error", port, s));
      end
      if (got.size() != frames[s].data.size()) begin
        fail($sformatf(
             "port %0d: frame %0d length %0d, expected %0d",
             port,
             s,
             got.size(),
             frames[s].data.size()
             ));
      end
    end else if (frames[s].err == FERR_NONE) begin
      fail($sformatf("port %0d: frame %0d ended with error %0d", port, s, err));
    end
    for (int i = 0; i < got.size() && i < frames[s].data.size(); i++) begin
      if (got[i] != frames[s].data[i]) begin
        fail($sformatf(
             "port %0d: frame %0d byte %0d is %02x, expected %02x",
             port,
             s,
             i,
             got[i],
             frames[s].data[i]
             ));
        break;
      end
    end
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_eg
    bit           busy;
    int           tc;
    int           gap;
    longint       granted_at;
    bit           first_seen;
    int           gap_len;
    int           credit;
    int           pace;
    byte unsigned got        [$];
    desc_t        desc;

    always @(negedge clk) begin
      grant[p] <= '0;
      if (line_rate != 0) begin
        eg_ready[p] <= (credit > 0);
      end else begin
        eg_ready[p] <= (int'($urandom_range(0, 99)) < ready_pct);
      end
      if (!rst_n) begin
        busy = 1'b0;
        gap  = 0;
        got.delete();
      end
      if (rst_n && !busy && gap == 0 && (cycle >= block_until || !block_mask[p])) begin
        for (int t = 0; t < NUM_TC; t++) begin
          if (qhead[p][t].valid && !busy) begin
            busy = 1'b1;
          end
        end
        if (busy) begin
          for (int t = NUM_TC - 1; t >= 0; t--) begin
            if (qhead[p][t].valid) begin
              tc = t;
              break;
            end
          end
          grant[p] <= '{
              valid: 1'b1,
              local_src: 1'b0,
              tc: TC_W'(tc),
              max_sdu: LEN_W'(MAX_FRAME)
          };
          granted_at = cycle;
          first_seen = 1'b0;
          got.delete();
        end
      end else if (gap > 0) begin
        gap--;
      end
    end

    always @(posedge clk) begin
      if (rst_n && busy && eg_word[p].valid && !first_seen) begin
        first_seen = 1'b1;
        if (int'(cycle - granted_at) > max_first) begin
          max_first = int'(cycle - granted_at);
        end
      end
      // Line-rate egress with a look-ahead of three words: a new word is due
      // every 8 cycles. A frame from the host is complete before it is
      // granted, so its look-ahead must never run dry.
      if (line_rate != 0) begin
        if (!busy || got.size() == 0) begin
          credit  = 3;
          pace    = 0;
          gap_len = 0;
        end else begin
          pace++;
          if (pace == 8) begin
            pace = 0;
            if (credit < 3) begin
              credit++;
            end else if (!eg_word[p].valid) begin
              gap_len++;
              if (gap_len == 1 && int'(desc.in_port) == HOST_PORT) begin
                fail($sformatf("port %0d: host frame underrun at line rate", p));
              end
            end
          end
        end
        if (eg_word[p].valid && eg_ready[p] && credit > 0) begin
          credit--;
        end
      end
      if (rst_n && eg_word[p].valid && eg_ready[p]) begin
        eg_word_t w;
        w = eg_word[p];
        if (!busy) begin
          fail($sformatf("port %0d: word without a grant", p));
        end
        if (w.sof != (got.size() == 0)) begin
          fail($sformatf("port %0d: sof out of place", p));
        end
        if (w.sof) begin
          desc = eg_desc[p];
        end
        if (!w.skip) begin
          for (int i = 0; i < (w.eof ? int'(w.nbytes) : WORD_BYTES); i++) begin
            got.push_back(w.data[8*i+:8]);
          end
        end
        if (w.eof && !w.skip) begin
          int ser;
          ser = serial_of(got);
          if (frames.exists(
                  ser
              ) && (int'(desc.tag) != (ser & 8'hFF) || int'(desc.in_port) != frames[ser].lane ||
                    (frames[ser].lane != HOST_PORT && int'(desc.rr_acc) != ser))) begin
            fail($sformatf("port %0d: descriptor of frame %0d does not match", p, ser));
          end
        end
        if (w.eof) begin
          check_frame(p, tc, got, w.err, w.skip);
          busy = 1'b0;
          gap  = int'($urandom_range(0, eg_gap_max));
        end
      end
    end
  end

  // ===========================================================================
  // Host egress
  // ===========================================================================

  byte unsigned hrx_got[$];

  always @(negedge clk) begin
    hrx_tready <= (int'($urandom_range(0, 99)) < ready_pct);
  end

  // Frames are checked where the host reader hands them to the stream
  // adapter, and the stream must then carry the good ones in the same order.
  byte unsigned hrd_got   [$];
  int           hrx_expect[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.word[HOST_PORT].valid && u_dut.word_ready[HOST_PORT]) begin
      eg_word_t w;
      w = u_dut.word[HOST_PORT];
      if (w.sof != (hrd_got.size() == 0)) begin
        fail("host reader: sof out of place");
      end
      if (!w.skip) begin
        for (int i = 0; i < (w.eof ? int'(w.nbytes) : WORD_BYTES); i++) begin
          hrd_got.push_back(w.data[8*i+:8]);
        end
      end
      if (w.eof) begin
        if (!w.skip) begin
          if (w.err != FERR_NONE) begin
            fail("host reader: errored frame sent to the host");
          end
          hrx_expect.push_back(serial_of(hrd_got));
        end
        check_frame(HOST_PORT, 0, hrd_got, w.err, w.skip);
        hrd_got.delete();
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && hrx_tvalid && hrx_tready) begin
      for (int i = 0; i < 4; i++) begin
        if (hrx_tkeep[i]) begin
          hrx_got.push_back(hrx_tdata[8*i+:8]);
        end
      end
      if (hrx_tlast) begin
        int s;
        s = serial_of(hrx_got);
        if (hrx_expect.size() == 0 || hrx_expect[0] != s) begin
          fail($sformatf("host stream: frame %0d out of order", s));
        end else begin
          void'(hrx_expect.pop_front());
          if (hrx_got != frames[s].data) begin
            fail($sformatf("host stream: frame %0d bytes differ", s));
          end
        end
        hrx_got.delete();
      end
    end
  end

  // ===========================================================================
  // Frame retirement: a frame leaves the id table once every copy is out
  // ===========================================================================

  // A frame whose copies were all refused is cut at its next cell boundary
  // and freed while the port still receives it, so it need not have ended.

  always @(posedge clk) begin
    foreach (id_owner[i]) begin
      int s;
      s = id_owner[i];
      if (frames[s].accepted && frames[s].copies_left == 0 &&
          cycle > frames[s].accepted_at + 4 &&
          !(u_dut.prog_end[frames[s].lane].active &&
            int'(u_dut.prog_end[frames[s].lane].id) == frames[s].id) &&
          !(u_dut.prog[frames[s].lane].active &&
            int'(u_dut.prog[frames[s].lane].id) == frames[s].id)) begin
        id_owner.delete(i);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic int pending();
    int n;
    n = dec_q.size();
    for (int q = 0; q <= NUM_QUEUES; q++) begin
      n += expect_q[q].size();
    end
    return n + hrx_expect.size();
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "unicast";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    num_frames    = 40;
    reset_at      = 0;
    line_rate     = 0;
    watchdog      = 200000;
    min_len       = 64;
    max_len       = 1518;
    lock_step     = 0;
    mcast_pct     = 0;
    err_pct       = 0;
    late_dec_pct  = 50;
    ready_pct     = 80;
    host_in       = 1;
    block_until   = 0;
    block_mask    = 0;
    expect_drops  = 0;
    rsv_queue     = -1;
    rsv_cells     = 0;
    be_queue_port = -1;
    burst         = 0;
    bank_lag      = 0;
    if (!$value$plusargs("lag_hold=%d", lag_hold)) lag_hold = 20;
    if (!$value$plusargs("burst_skew=%d", burst_skew)) burst_skew = 1;
    if (!$value$plusargs("burst_host=%d", burst_host)) burst_host = 2;
    host_b2b    = 0;
    host_frames = -1;
    host_long_pct = 0;
    short_sof = 0;
    pop_gap_min = 1 << 30;
    read_pop_min = 1 << 30;
    reserve_all = 1'b0;
    rsv_raise = 1'b0;
    raise_at = 0;
    raise_refused = 0;
    sof_storm = 1'b0;
    eg_gap_max = 4;
    all_done = 0;
    short_cycles = 0;
    foreach (rsv_peak[q]) rsv_peak[q] = 0;
    case (test_name)
      "unicast": begin
        line_rate = 1;
      end
      "multicast": begin
        mcast_pct    = 70;
        expect_drops = 2;
      end
      "lockstep": begin
        lock_step  = 1;
        line_rate  = 1;
        num_frames = 60;
        ready_pct  = 100;
      end
      "broadcast": begin
        lock_step    = 1;
        line_rate    = 1;
        num_frames   = 40;
        mcast_pct    = 100;
        ready_pct    = 100;
        expect_drops = 2;
      end
      "burst65": begin
        burst     = 1;
        lock_step = 1;
        line_rate = 1;
        ready_pct = 100;
      end
      "host_b2b": begin
        host_b2b    = 1;
        num_frames  = 0;
        host_frames = 200;
        ready_pct   = 100;
        watchdog    = 400000;
      end
      "limit": begin
        limit_test   = 1;
        host_in      = 0;
        block_until  = 30000;
        block_mask   = 8'h0C;
        expect_drops = 1;
      end
      "runt_late": begin
        runt_test = 1;
        host_in   = 0;
      end
      "bank_lag": begin
        bank_lag     = 1;
        lock_step    = 1;
        host_in      = 0;
        num_frames   = 60;
        ready_pct    = 100;
        late_dec_pct = 0;
      end
      "runt_close": begin
        runt_close = 1;
        host_in    = 0;
        ready_pct  = 100;
        eg_gap_max = 0;
      end
      "reset": begin
        reset_at  = 3000;
        mcast_pct = 30;
      end
      "errors": begin
        err_pct   = 30;
        mcast_pct = 30;
      end
      "host_long": begin
        num_frames    = 20;
        host_frames   = 40;
        host_long_pct = 30;
      end
      "full": begin
        num_frames   = 60;
        min_len      = 600;
        max_len      = 1518;
        block_until  = 40000;
        block_mask   = 8'hFF;
        mcast_pct    = 20;
        expect_drops = 1;
      end
      "sof_storm": begin
        sof_storm   = 1'b1;
        host_in     = 0;
        block_until = 8000;
        block_mask  = 8'hFF;
        ready_pct   = 100;
        eg_gap_max  = 0;
      end
      "pop_close": begin
        num_frames  = 80;
        min_len     = 64;
        max_len     = 64;
        mcast_pct   = 100;
        err_pct     = 50;
        ready_pct   = 100;
        eg_gap_max  = 0;
        block_until = 1500;
        block_mask  = 8'hFF;
      end
      "reserve_all": begin
        reserve_all  = 1'b1;
        block_until  = 70000;
        block_mask   = 8'hFF;
        expect_drops = 1;
        ready_pct    = 100;
        watchdog     = 300000;
      end
      "reserve_raise": begin
        rsv_raise     = 1'b1;
        num_frames    = 60;
        min_len       = 1000;
        max_len       = 1518;
        block_until   = 60000;
        block_mask    = 8'h02;
        be_queue_port = 1;
        rsv_queue     = 1 * NUM_TC + 7;
        rsv_cells     = 200;
        expect_drops  = 1;
        watchdog      = 300000;
      end
      "reserve": begin
        num_frames    = 60;
        min_len       = 1000;
        max_len       = 1518;
        block_until   = 60000;
        block_mask    = 8'h02;
        be_queue_port = 1;
        rsv_queue     = 1 * NUM_TC + 7;
        rsv_cells     = 200;
        expect_drops  = 1;
      end
      default: begin
        $fatal(1, "tb_qm: unknown test %s", test_name);
      end
    endcase

    rst_n   = 1'b0;
    cycle   = 0;
    timebus = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      drv_beat[p]  = '0;
      drv_stamp[p] = '0;
    end
    htx_tvalid = 1'b0;
    htx_tdata  = '0;
    htx_tkeep  = '0;
    htx_tlast  = 1'b0;
    htx_tuser  = '0;
    hrx_tready = 1'b0;
    grant      = '0;
    eg_ready   = '0;
    dec        = '0;
    for (int q = 0; q <= NUM_QUEUES; q++) begin
      qcfg[q].reserve = '0;
      qcfg[q].limit   = 12'd2048;
    end
    if (limit_test != 0) begin
      qcfg[qof(2, 0)].limit   = 12'd100;
      qcfg[qof(7, 7)].reserve = 12'(NUM_CELLS - PART_CELLS - 121);
    end
    if (rsv_queue >= 0) begin
      qcfg[rsv_queue].reserve = rsv_raise ? '0 : 12'(rsv_cells);
      qcfg[qof(1, 0)].limit   = 12'd4095;
    end
    if (reserve_all) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        qcfg[qof(p, 7)].reserve = 12'(ALL_RESERVE);
      end
    end
    for (int p = 0; p < NUM_BPORTS; p++) begin
      port_cfg[p]         = '0;
      port_cfg[p].max_len = LEN_W'(1536);
      port_cfg[p].rx_en   = 1'b1;
      port_cfg[p].tx_en   = 1'b1;
    end
    if (test_name == "reserve" || rsv_raise) begin
      port_cfg[2].max_len = LEN_W'(64);
    end
    if (reserve_all) begin
      port_cfg[HOST_PORT].max_len = LEN_W'(64);
    end
    if (sof_storm) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_cfg[p].max_len = LEN_W'(64);
      end
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    begin
      int waited;
      waited = 0;
      while (!ready) begin
        @(negedge clk);
        waited++;
      end
      if (waited > 600) begin
        fail($sformatf("ready after %0d cycles", waited));
      end
      $display("tb_qm: ready after %0d cycles", waited);
    end

    for (int l = 0; l < NUM_PORTS; l++) begin
      automatic int lane = l;
      fork
        lane_traffic(lane, num_frames);
      join_none
    end
    if (host_in != 0) begin
      fork
        lane_traffic(HOST_PORT, (host_frames >= 0) ? host_frames : num_frames / 2);
      join_none
    end
    if (reset_at != 0) begin
      // Core reset in mid-traffic: everything in flight is lost, and the
      // checks restart with the traffic after INIT_DONE.
      while (cycle < reset_at) begin
        @(negedge clk);
      end
      disable fork;
      rst_n = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        drv_beat[p]  = '0;
        drv_stamp[p] = '0;
      end
      htx_tvalid = 1'b0;
      htx_tlast  = 1'b0;
      repeat (5) @(negedge clk);
      frames.delete();
      id_owner.delete();
      dec_q.delete();
      hrd_got.delete();
      hrx_got.delete();
      hrx_expect.delete();
      for (int q = 0; q <= NUM_QUEUES; q++) begin
        expect_q[q].delete();
      end
      for (int l = 0; l < NUM_BPORTS; l++) begin
        plan_q[l].delete();
        drops_seen[l]     = 0;
        refused[l]        = 0;
        delivered_port[l] = 0;
      end
      foreach (class_drops[p, c]) begin
        class_drops[p][c]   = 0;
        refused_class[p][c] = 0;
      end
      delivered   = 0;
      skipped     = 0;
      sent_frames = 0;
      rst_n       = 1'b1;
      begin
        int waited;
        waited = 0;
        @(negedge clk);
        while (!ready) begin
          @(negedge clk);
          waited++;
        end
        if (waited > 600) begin
          fail($sformatf("ready after %0d cycles following the second reset", waited));
        end
      end
      for (int l = 0; l < NUM_PORTS; l++) begin
        automatic int lane = l;
        fork
          lane_traffic(lane, num_frames / 2);
        join_none
      end
      fork
        lane_traffic(HOST_PORT, num_frames / 4);
      join_none
    end
    wait fork;


    while (pending() != 0 && cycle < watchdog) begin
      @(negedge clk);
    end
    repeat (200) @(negedge clk);

    // ===========================================================================
    // Final checks
    // ===========================================================================

    if (cycle >= watchdog) begin
      fail($sformatf("watchdog at cycle %0d with %0d copies pending", cycle, pending()));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        if (class_drops[p][c] != refused_class[p][c]) begin
          fail($sformatf(
               "port %0d class %0d: %0d class drops for %0d refused copies",
               p,
               c,
               class_drops[p][c],
               refused_class[p][c]
               ));
        end
      end
    end
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (drops_seen[p] != refused[p] && nocell_seen == 0) begin
        fail($sformatf(
             "port %0d: %0d drop pulses for %0d refused copies", p, drops_seen[p], refused[p]));
      end
      if (expect_drops == 0 && drops_seen[p] != 0) begin
        fail($sformatf("port %0d: %0d unexpected drops", p, drops_seen[p]));
      end
    end
    // Limit 100 takes four frames of 24 cells, and the 34 pool cells left
    // after them take one more.
    if (limit_test != 0 && (delivered_port[2] != 4 || delivered_port[3] != 1)) begin
      fail($sformatf(
           "admitted %0d and %0d frames, expected 4 and 1", delivered_port[2], delivered_port[3]));
    end
    if (nocell_seen != 0) begin
      fail($sformatf("%0d frames ran out of cells", nocell_seen));
    end
    if (expect_drops == 1 && (refused.sum() == 0)) begin
      fail("no copy was refused in a congestion test");
    end
    foreach (frames[s]) begin
      if (frames[s].copies_left != 0) begin
        fail($sformatf(
             "frame %0d (lane %0d, dest %0h, tc %0d, id %0d) still has %0d copies to send",
             s,
             frames[s].lane,
             frames[s].dest,
             frames[s].tc,
             frames[s].id,
             frames[s].copies_left
             ));
      end
      if (test_name == "reserve" && frames[s].tc == 7 && frames[s].copies_left != 0) begin
        fail($sformatf("scheduled frame %0d lost", s));
      end
      if (frames[s].latest) begin
        latest_seen++;
        if (frames[s].free_at_dec != 0) begin
          fail($sformatf("frame %0d decided late with %0d free pool cells, not an empty pool", s,
                         frames[s].free_at_dec));
        end
        if (frames[s].bytes_at_dec < LATE_DEC_BYTE) begin
          fail($sformatf("frame %0d decided at byte %0d, before byte %0d", s,
                         frames[s].bytes_at_dec, LATE_DEC_BYTE));
        end
      end
    end
    $display("tb_qm: buffer status compared in %0d quiet spells, the free count in %0d",
             stat_checks, stat_free_checks);
    if (stat_checks == 0 || stat_free_checks == 0) begin
      fail("buffer status never compared");
    end
    if (rsv_raise) begin
      $display("tb_qm: %0d scheduled copies refused while the raise was incomplete", raise_refused);
      if (raise_at == 0) begin
        fail("reserve never raised");
      end
      foreach (qcfg[q]) begin
        if (rsv_of(q) != int'(qcfg[q].reserve)) begin
          fail($sformatf("queue %0d reserve in force %0d after drain, QCFG holds %0d", q, rsv_of(q),
                         qcfg[q].reserve));
        end
      end
    end
    if (reserve_all) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsv_peak[qof(p, 7)] < ALL_RESERVE) begin
          fail($sformatf("queue of port %0d class 7 charged %0d cells at most, its reserve is %0d", p,
                         rsv_peak[qof(p, 7)], ALL_RESERVE));
        end
      end
    end
    $display("tb_qm: free list short of the unused reserves in %0d cycles", short_cycles);
    if (test_name == "reserve" && latest_seen == 0) begin
      fail("no frame decided at the latest byte");
    end
    if (int'(u_dut.u_free.o_free_count) != NUM_CELLS - PART_CELLS) begin
      fail($sformatf(
           "%0d free cells after drain, expected %0d",
           u_dut.u_free.o_free_count,
           NUM_CELLS - PART_CELLS
           ));
    end
    for (int q = 0; q <= NUM_QUEUES; q++) begin
      if (u_dut.u_adm.charge_r[q] != '0) begin
        fail($sformatf("queue %0d still charged %0d cells", q, u_dut.u_adm.charge_r[q]));
      end
      if (u_dut.u_adm.cnt_r[q] != '0) begin
        fail($sformatf("queue %0d still holds %0d frames", q, u_dut.u_adm.cnt_r[q]));
      end
    end
    for (int p = 0; p < NUM_BPORTS; p++) begin
      if (u_dut.owed[p] != 0) begin
        fail($sformatf("writer %0d still owed %0d cells after drain", p, u_dut.owed[p]));
      end
    end

    $display(
        "tb_qm: test %s seed %0d: %0d frames sent, %0d delivered, %0d skipped, %0d refused, first word after %0d cycles at most, bank wait %0d cycles at most, %0d cycles",
        test_name, seed, sent_frames, delivered, skipped, refused.sum(), max_first, max_wait,
        cycle);
    $display("tb_qm: %0d MAC starts of frame with fewer than %0d cells", short_sof, SPARE_CELLS);
    $display(
        "tb_qm: writer %0d staged %0d words at most, its bank waits %0d cycles at most, %0d on average over %0d writes",
        LAG_LANE, lag_stage_max, lag_wait_max, (lag_grants == 0) ? 0 : lag_wait_sum / lag_grants,
        lag_grants);
    $display(
        "tb_qm: pops of a port at least %0d cycles apart, at least %0d cycles after a next-frame read, %0d with a read pending, reads deferred at most %0d cycles",
        pop_gap_min, read_pop_min, pop_near, read_wait_max);
    if (test_name == "pop_close" && (read_wait_max == 0 || pop_gap_min > 6)) begin
      fail("no deferred next-frame read and no pops six cycles apart");
    end
    $display("tb_qm: charges beyond the reserves peaked at %0d of %0d pool cells", pool_peak,
             pool_size);
    if (pool_excess != 0) begin
      fail($sformatf("shared pool exceeded by up to %0d cells", pool_excess));
    end
    $display("tb_qm: %0d admissions checked against the rule, %0d differ", rule_checked,
             rule_errors);
    if (runt_test != 0) begin
      $display("tb_qm: %0d runt ends met a late drop decision", runt_meets);
      if (runt_meets == 0) begin
        fail("no runt ended in the cycle of a late drop decision");
      end
    end
    if (runt_close != 0) begin
      $display("tb_qm: %0d runt ends met a status record still waiting", runt_waits);
      if (runt_waits == 0) begin
        fail("no runt ended while the status of the frame before waited");
      end
    end
    $display("tb_qm: a writer held two end records in %0d cycles", two_records);
    if (rule_checked == 0 && sent_frames != 0) begin
      fail("no admission was checked against the rule");
    end
    if (errors != 0) begin
      $fatal(1, "tb_qm: FAIL with %0d errors", errors);
    end
    $display("tb_qm: PASS");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > longint'(watchdog) + 1000) begin
      $fatal(1, "tb_qm: FAIL, watchdog");
    end
  end

endmodule
