// =============================================================================
// tb_psf_tests.svh : directed and random tests of the PSF testbench
// =============================================================================

bit check_counters;
int used_sh[$];

// Frames of one lane, one after another
task automatic stream(int lane, int count, int len_lo, int len_hi, int sh, int tc_lo, int tc_hi);
  for (int i = 0; i < count; i++) begin
    send(lane, int'($urandom_range(len_lo, len_hi)), 1'b1, sh, int'($urandom_range(tc_lo, tc_hi)));
  end
endtask

// Random traffic on the lanes in mask, random handles from the list
task automatic lane_traffic(int lane, int count, int len_lo, int len_hi);
  for (int i = 0; i < count; i++) begin
    int s;
    int pick;
    pick = int'($urandom_range(0, used_sh.size()));
    s = new_frame(
        lane,
        int'($urandom_range(
            len_lo, len_hi
        )),
        pick < used_sh.size(),
        (pick < used_sh.size()) ? used_sh[pick] : 0,
        int'($urandom_range(
            0, NUM_TC - 1))
    );
    if ($urandom_range(0, 9) == 0) frames[s].pre_drop = DROP_NO_DEST;
    send_frame(s);
  end
endtask

task automatic random_traffic(int lanes_mask, int per_lane, int len_lo, int len_hi);
  for (int l = 0; l < LANES; l++) begin
    if (lanes_mask[l]) begin
      automatic int ll = l;
      fork
        lane_traffic(ll, per_lane, len_lo, len_hi);
      join_none
    end
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
endtask

task automatic readback(logic [11:0] addr, logic [31:0] value, logic [31:0] mask);
  logic [31:0] v;
  reg_write(addr, value);
  reg_read(addr, v);
  if ((v & mask) != (value & mask))
    fail($sformatf("register %03x read %08x, wrote %08x", addr, v, value));
endtask

// Random filters over handles 1 to 24, gates 0 to 7, meters with ample rates
task automatic random_filters();
  used_sh.delete();
  for (int m = 0; m < 8; m++) begin
    write_meter(m, 16384, 4096, 60000, 20000, 1'b0, 1'b0, 1'b0);
  end
  for (int sh = 1; sh <= 24; sh++) begin
    m_filter_t f;
    f = flt(
        $urandom_range(
            0, 5
        ) != 0,
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 7
        ),
        $urandom_range(
            0, 7
        ),
        ($urandom_range(
            0, 3
        ) == 0) ? $urandom_range(
            64, 400
        ) : 0,
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 7
        ),
        $urandom_range(
            0, 3) == 0
    );
    write_filter(sh, f);
    used_sh.push_back(sh);
  end
  reg_write(R_SG_STATES, 32'hFFFF_FF00 | 32'($urandom_range(0, 255)));
  reg_write(R_SG_IPV, {4'hB, 4'h0, 4'h0, 4'hC, 4'h0, 4'h0, 4'h9, 4'h0});
endtask

// ===========================================================================
// Directed outcomes
// ===========================================================================

task automatic test_filters();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFD);
  reg_write(R_SG_IPV, 32'h0000_0E00);
  write_filter(1, flt(1, 1, 0, 0, 0, 0, 0, 0));
  write_filter(2, flt(1, 1, 0, 1, 0, 0, 0, 0));
  write_filter(3, flt(1, 0, 5, 0, 0, 0, 0, 0));
  write_filter(4, flt(0, 1, 0, 1, 0, 0, 0, 0));
  write_filter(5, flt(1, 1, 0, 0, 50, 0, 0, 1));
  write_filter(6, flt(1, 1, 0, 0, 200, 0, 0, 1));
  write_filter(7, flt(1, 1, 0, 2, 0, 0, 0, 0));
  write_filter(8, flt(1, 1, 0, 0, 63, 0, 0, 0));
  write_filter(9, flt(1, 1, 0, 0, 150, 0, 0, 0));
  used_sh = '{1, 2, 3, 4, 5, 6, 7, 8, 9};

  // Open gate, closed gate, priority match and mismatch, disabled filter
  send(0, 100, 1, 1, 3);
  send(0, 100, 1, 2, 3);
  send(0, 100, 1, 3, 2);
  send(0, 100, 1, 3, 5);
  send(0, 100, 1, 4, 3);
  send(0, 100, 0, 0, 3);

  // IPV of gate 2
  send(1, 120, 1, 7, 1);

  // Oversize before the decision blocks the stream
  send(2, 90, 1, 5, 0);
  send(2, 40, 1, 5, 0);

  // Oversize after the decision, then blocked, then cleared
  send(3, 300, 1, 6, 0);
  send(3, 100, 1, 6, 0);
  reg_write(R_BLOCKED, 32'h0000_0040);
  send(3, 100, 1, 6, 0);

  // A clear of BLOCKED in the cycle in which an oversize frame blocks the stream
  write_filter(16, flt(1, 1, 0, 0, 100, 0, 0, 1));
  used_sh.push_back(16);
  fork
    send(3, 150, 1, 16, 0);
    clear_at_end(3, 16);
  join
  send(3, 80, 1, 16, 0);
  reg_write(R_BLOCKED, 32'h0001_0000);
  send(3, 80, 1, 16, 0);

  // Decision after the end, over and within the maximum SDU
  send(4, 64, 1, 8, 0);
  send(4, 64, 1, 9, 0);
  send(4, 150, 1, 9, 0);
  send(4, 151, 1, 9, 0);

  // A decision whose handle the lookup did not give is held for a refetch
  begin
    int s;
    s = new_frame(6, 120, 1, 1, 0);
    frames[s].lkp_none = 1;
    send_frame(s);
  end

  // A frame of one beat
  begin
    int s;
    s = new_frame(7, 2, 1, 1, 0);
    frames[s].pre_drop = DROP_RX_ERR;
    send_frame(s);
  end

  // Earlier drop causes pass unchanged
  begin
    int s;
    s = new_frame(5, 100, 1, 2, 0);
    frames[s].pre_drop = DROP_RX_ERR;
    send_frame(s);
  end
  wait_idle();
  check_irq_blocked();

  // Random mix with backpressure
  dec_ready_pct = 70;
  random_filters();
  random_traffic(9'h1FF, 12, 64, 400);
  dec_ready_pct = 100;
endtask

// Drive a W1C of one BLOCKED bit in the cycle of the lane's next last beat
task automatic clear_at_end(int lane, int sh);
  int waited;
  do begin
    @(negedge clk);
    #1;
  end while (!(drv_beat[lane].valid && drv_beat[lane].eof));
  reg_req       = '0;
  reg_req.valid = 1'b1;
  reg_req.write = 1'b1;
  reg_req.addr  = R_BLOCKED + 12'(4 * (sh / 32));
  reg_req.wdata = 32'h1 << (sh % 32);
  reg_req.strb  = 4'hF;
  @(negedge clk);
  reg_req = '0;
  waited  = 0;
  while (!reg_rsp.ready && waited < REG_BOUND) begin
    @(negedge clk);
    waited++;
  end
  if (!m_blocked[sh]) fail("model lost the block that met a clear");
endtask

task automatic check_irq_blocked();
  logic [31:0] v;
  reg_read(R_IRQ_STATUS, v);
  if (!v[0]) fail("IRQ_STATUS.BLOCKED not set after a block");
  reg_write(R_IRQ_ENABLE, 32'h1);
  @(negedge clk);
  if (!irq) fail("o_irq low with BLOCKED enabled");
  reg_write(R_IRQ_STATUS, 32'h1);
  @(negedge clk);
  if (irq) fail("o_irq high after clearing BLOCKED");
endtask

// ===========================================================================
// Meters, one lane at a time so that every charge is uncontended
// ===========================================================================

task automatic test_meters();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  // 0.5 byte per cycle committed, 0.25 excess, small bursts
  write_meter(3, 2048, 1024, 1000, 500, 1'b0, 1'b0, 1'b0);
  write_filter(10, flt(1, 1, 0, 0, 0, 1, 3, 0));
  used_sh = '{10};
  stream(0, 40, 100, 300, 10, 0, 7);
  wait_idle();

  // Coupled, drop yellow
  write_meter(4, 1024, 512, 600, 1200, 1'b1, 1'b1, 1'b0);
  write_filter(11, flt(1, 1, 0, 0, 0, 1, 4, 0));
  used_sh.push_back(11);
  stream(1, 30, 64, 200, 11, 0, 7);
  repeat (3000) @(negedge clk);
  stream(1, 20, 64, 200, 11, 0, 7);
  wait_idle();

  // Mark all red after the first red frame, then clear
  write_meter(5, 512, 0, 400, 0, 1'b0, 1'b0, 1'b1);
  write_filter(12, flt(1, 1, 0, 0, 0, 1, 5, 0));
  used_sh.push_back(12);
  stream(2, 12, 100, 200, 12, 0, 7);
  repeat (4000) @(negedge clk);
  stream(2, 3, 100, 200, 12, 0, 7);
  reg_write(R_MARK_RED, 32'h0000_0020);
  stream(2, 4, 100, 200, 12, 0, 7);
  wait_idle();

  // Minimum frames decided after their end, at line rate
  write_meter(6, 3000, 0, 300, 0, 1'b0, 1'b0, 1'b0);
  write_filter(13, flt(1, 1, 0, 0, 0, 1, 6, 0));
  used_sh.push_back(13);
  stream(3, 40, 64, 64, 13, 0, 7);
  wait_idle();

  // A one-byte committed bucket is green only when exactly full
  write_meter(2, 4096, 0, 1, 0, 1'b0, 1'b0, 1'b0);
  write_filter(15, flt(1, 1, 0, 0, 0, 1, 2, 0));
  used_sh.push_back(15);
  stream(5, 20, 64, 160, 15, 0, 7);
  wait_idle();

  // Rate over a long run: passed bytes stay within CIR times time plus CBS
  check_rate();
endtask

task automatic check_rate();
  longint start;
  longint passed;
  int     s0;
  write_meter(7, 1638, 0, 2000, 0, 1'b0, 1'b0, 1'b0);
  write_filter(14, flt(1, 1, 0, 0, 0, 1, 7, 0));
  used_sh.push_back(14);
  start = cycle;
  s0    = next_serial;
  stream(4, 200, 100, 100, 14, 0, 0);
  wait_idle();
  passed = 0;
  for (int s = s0; s < next_serial; s++) if (frames[s].passed) passed += frames[s].len;
  // 1638/4096 bytes per cycle is 0.4 B/cycle, one fifth of the offered rate
  if (passed > 2000 + (cycle - start) * 1638 / 4096 + 100 ||
      passed < (cycle - start) * 1638 / 4096 - 400) begin
    fail($sformatf("meter passed %0d bytes in %0d cycles", passed, cycle - start));
  end
  $display("tb_psf: rate %0d bytes in %0d cycles", passed, cycle - start);
endtask

// ===========================================================================
// Nine lanes of minimum frames at line rate
// ===========================================================================

task automatic test_line_rate();
  int stall_cycles;
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  reg_write(R_SG_IPV, 32'h0000_00A0);
  used_sh.delete();
  for (int l = 0; l < LANES; l++) begin
    write_meter(l, 16384, 0, 60000, 0, 1'b0, 1'b0, 1'b0);
    write_filter(20 + l, flt(1, 1, 0, l % 2, 0, 1, l, 0));
    used_sh.push_back(20 + l);
  end
  stall_cycles = 0;
  fork
    begin
      for (int l = 0; l < LANES; l++) begin
        automatic int ll = l;
        fork
          stream(ll, 60, 64, 64, 20 + ll, 0, 7);
        join_none
      end
      #1;
      while (lane_sum() != 0) @(negedge clk);
    end
    begin
      repeat (20) @(negedge clk);
      while (lane_sum() != 0) begin
        @(posedge clk);
        if (dec_in.valid && !dec_in_ready) stall_cycles++;
      end
    end
  join
  if (stall_cycles != 0) fail($sformatf("line rate: %0d stalled decision cycles", stall_cycles));
endtask

// ===========================================================================
// Register access in mid-traffic
// ===========================================================================

task automatic test_regs();
  logic [31:0] v;
  bit          err;
  check_counters = 1;
  random_filters();
  fork
    random_traffic(9'h1FF, 20, 64, 300);
    begin
      for (int i = 0; i < 30; i++) begin
        int sh;
        sh = used_sh[$urandom_range(0, used_sh.size()-1)];
        write_filter(sh, flt(
                     1,
                     $urandom_range(
                         0, 1
                     ),
                     $urandom_range(
                         0, 7
                     ),
                     $urandom_range(
                         0, 7
                     ),
                     0,
                     $urandom_range(
                         0, 1
                     ),
                     $urandom_range(
                         0, 7
                     ),
                     0
                     ));
        reg_write(R_SG_STATES, 32'hFFFF_FF00 | 32'($urandom_range(0, 255)));
        tbl_cmd(4, sh, 0, 0);
        write_meter($urandom_range(0, 7), 16384, 4096, 60000, 20000, 1'b0, 1'b0, 1'b0);
        repeat ($urandom_range(5, 60)) @(negedge clk);
      end
    end
  join

  // Read back a filter
  write_filter(30, flt(1, 0, 6, 17, 1234, 1, 200, 1));
  tbl_cmd(0, 30, 0, 0);
  reg_read(R_TBL_DATA + 0, v);
  if (v != (32'd1 | (32'd6 << 2) | (32'd17 << 5) | (32'd1 << 10) | (32'd200 << 11) | (32'd1 << 19)))
    fail($sformatf("filter read back %08x", v));
  reg_read(R_TBL_DATA + 4, v);
  if (v != 32'd1234) fail($sformatf("MAX_SDU read back %0d", v));

  // A full meter reads back its burst sizes as buckets
  repeat (200) @(negedge clk);
  tbl_cmd(1, 3, 0, 0);
  reg_read(R_TBL_DATA + 16, v);
  if (v != 32'd60000) fail($sformatf("meter C bucket read %0d", v));
  reg_read(R_TBL_DATA + 20, v);
  if (v != 32'd20000) fail($sformatf("meter E bucket read %0d", v));
  reg_read(R_TBL_DATA + 0, v);
  if (v != (32'd16384 | (32'd4096 << 16))) fail($sformatf("meter rates read %08x", v));

  // Read-back of the direct registers
  readback(R_IRQ_ENABLE, 32'h3, 32'h3);
  readback(R_SG_CTRL, 32'h0, 32'h1);
  readback(R_SG_LEN, 32'd17, 32'h7F);
  readback(R_SG_CYCLE, 32'd123456, 32'h3FFF_FFFF);
  readback(R_SG_BASE_NS, 32'd999, 32'h3FFF_FFFF);
  readback(R_SG_SEC_LO, 32'hDEAD_BEEF, 32'hFFFF_FFFF);
  readback(R_SG_SEC_HI, 32'h0000_1234, 32'h0000_FFFF);
  readback(R_SG_IPV + 4, 32'h89AB_CDEF, 32'hFFFF_FFFF);
  for (int k = 0; k < 4; k++) begin
    for (int j = 0; j < 8; j++) m_ipv[8*k+j] = '0;
    reg_write(R_SG_IPV + 12'(4 * k), 0);
  end
  reg_read(R_SG_STATES, v);
  reg_read(R_SG_OPER, v);
  if (v != m_gates) fail($sformatf("SG_OPER_STATES %08x, expected %08x", v, m_gates));
  reg_read(R_TBL_CMD, v);
  for (int k = 0; k < 8; k++) begin
    reg_read(R_BLOCKED + 12'(4 * k), v);
    for (int j = 0; j < 32; j++) begin
      if (v[j] != m_blocked[32*k+j]) fail($sformatf("BLOCKED bit %0d", 32 * k + j));
    end
    reg_read(R_MARK_RED + 12'(4 * k), v);
    for (int j = 0; j < 32; j++) begin
      if (v[j] != m_mark_red[32*k+j]) fail($sformatf("MARK_RED bit %0d", 32 * k + j));
    end
  end
  reg_read(12'h124, v);
  reg_read(12'h128, v);

  // Unlisted offsets and bad commands
  reg_access(1'b1, 12'h7F0, 32'h1, v, err);
  if (!err) fail("write of an unlisted offset without an error");
  reg_access(1'b1, R_IRQ_ENABLE + 12'h2, 32'h1, v, err);
  if (!err) fail("unaligned write without an error");
  reg_access(1'b0, 12'h7F0, '0, v, err);
  if (!err) fail("read of an unlisted offset without an error");
  reg_access(1'b1, R_TBL_CMD, 32'h0000_1400, v, err);
  if (!err) fail("write to the counter table without an error");
  reg_access(1'b1, R_TBL_CMD, 32'h0000_0700, v, err);
  if (!err) fail("table 7 without an error");
endtask

// ===========================================================================
// Stream gate schedule, swap and ToD set
// ===========================================================================

longint change_tod;
bit     change_seen;

always @(posedge clk) begin
  if (change_seen) begin
    change_tod  <= tod_ns_total;
    change_seen <= 1'b0;
  end
end

task automatic program_list(int len, longint cycle_ns, longint base_ns, bit [31:0] g[64],
                            longint ivl[64]);
  for (int i = 0; i < len; i++) begin
    reg_write(R_TBL_DATA + 0, g[i]);
    reg_write(R_TBL_DATA + 4, 32'(ivl[i]));
    tbl_cmd(2, i, 1, 0);
  end
  reg_write(R_SG_LEN, 32'(len));
  reg_write(R_SG_CYCLE, 32'(cycle_ns));
  reg_write(R_SG_BASE_NS, 32'(base_ns % 1_000_000_000));
  reg_write(R_SG_SEC_LO, 32'(base_ns / 1_000_000_000));
  reg_write(R_SG_SEC_HI, 0);
endtask

// Swap time from the spec: first cycle start at or after both the base and
// the ToD two cycles after the request plus the horizon
function automatic longint swap_time(longint base_ns, longint cycle_ns, longint req_tod);
  longint target;
  target = req_tod + 16_400;
  if (base_ns >= target) return base_ns;
  return base_ns + ((target - base_ns + cycle_ns - 1) / cycle_ns) * cycle_ns;
endfunction

task automatic request_change(longint base_ns, longint cycle_ns, int len, bit [31:0] g[64],
                              longint ivl[64]);
  longint req;
  @(negedge clk);
  reg_req       = '0;
  reg_req.valid = 1'b1;
  reg_req.write = 1'b1;
  reg_req.addr  = R_SG_CTRL;
  reg_req.wdata = 32'h3;
  reg_req.strb  = 4'hF;
  @(posedge clk);
  req = tod_ns_total + 32;
  @(negedge clk);
  reg_req = '0;
  wait (reg_rsp.ready);
  sg_change_pending = 1'b1;
  // The model list takes over from its swap time
  sg_old          = sg_cur;
  sg_cur.valid    = 1;
  sg_cur.swap_at  = swap_time(base_ns, cycle_ns, req);
  sg_cur.len      = len;
  sg_cur.cycle_ns = cycle_ns;
  for (int i = 0; i < 64; i++) begin
    sg_cur.gates[i] = g[i];
    sg_cur.ivl[i]   = ivl[i];
  end
  if (trace)
    $display(
        "tb_psf: %0d change base %0d cycle %0d req %0d swap %0d",
        cycle,
        base_ns,
        cycle_ns,
        req,
        sg_cur.swap_at
    );
endtask

bit [31:0] gate_prev;
bit        gate_check_on;
int        gate_checked;

always @(posedge clk) begin
  if (rst_n && gate_check_on) begin
    if (u_dut.gates != sched_gates()) begin
      fail($sformatf(
           "gates %08x, expected %08x at ToD %0d", u_dut.gates, sched_gates(), tod_ns_total));
    end
    gate_checked++;
  end
end

task automatic test_sched();
  bit [31:0] g[64];
  longint    ivl[64];
  longint    base;
  logic [31:0] v;
  check_counters = 1;
  use_sched_gates = 1;
  tod_ns_total = 64'd5_999_950_000;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'h0000_00FF);
  write_filter(40, flt(1, 1, 0, 3, 0, 0, 0, 0));
  write_filter(41, flt(1, 1, 0, 9, 0, 0, 0, 0));
  used_sh = '{40, 41};
  gate_check_on = 1;

  // Four entries of 2 us in a 10 us cycle, base in the past
  for (int i = 0; i < 64; i++) begin
    g[i]   = 32'h1 << (i + 3);
    ivl[i] = 2000;
  end
  g[1] = 32'h0000_0208;
  base = tod_ns_total - 1_234_567;
  program_list(4, 10_000, base, g, ivl);
  gate_prev = m_gates;
  request_change(base, 10_000, 4, g, ivl);
  fork
    begin
      stream(0, 40, 64, 600, 40, 0, 7);
    end
    begin
      stream(1, 40, 64, 600, 41, 0, 7);
    end
  join
  reg_read(R_STATUS, v);
  if (!v[2]) fail("list not running after the swap");
  check_list(2, 4, g, ivl, "admin after the first swap");

  // A second change with a base time in the future and more entries
  for (int i = 0; i < 64; i++) begin
    g[i]   = $urandom;
    ivl[i] = 300 + 100 * i;
  end
  base = tod_ns_total + 50_000;
  program_list(9, 7_000, base, g, ivl);
  request_change(base, 7_000, 9, g, ivl);
  stream(0, 30, 64, 300, 40, 0, 7);
  wait_idle();

  // The oper list reads back, the first list while the second is pending
  begin
    m_sched_t active;
    active = (tod_ns_total >= sg_cur.swap_at) ? sg_cur : sg_old;
    for (int i = 0; i < active.len; i++) begin
      tbl_cmd(3, i, 0, 0);
      reg_read(R_TBL_DATA + 0, v);
      if (v != active.gates[i]) fail($sformatf("oper entry %0d gates %08x", i, v));
      reg_read(R_TBL_DATA + 4, v);
      if (v != 32'(active.ivl[i])) fail($sformatf("oper entry %0d interval %0d", i, v));
    end
  end
  check_list(2, 9, g, ivl, "admin while the second list is pending or after its swap");
  while (tod_ns_total < sg_cur.swap_at + 1000) @(negedge clk);
  check_list(2, 9, g, ivl, "admin after the second swap");
  check_list(3, 9, g, ivl, "oper after the second swap");

  // A ToD set holds the gates and restarts the list
  if (trace) $display("tb_psf: %0d tod set test", cycle);
  test_tod_set(base);
  if (trace) $display("tb_psf: %0d tod set done", cycle);
  stream(1, 30, 64, 300, 41, 0, 7);
  wait_idle();

  // One admin entry rewritten, the others kept from the list in force
  g[2]   = 32'h0000_0208;
  ivl[2] = 650;
  reg_write(R_TBL_DATA + 0, g[2]);
  reg_write(R_TBL_DATA + 4, 32'(ivl[2]));
  tbl_cmd(2, 2, 1, 0);
  check_list(2, 9, g, ivl, "admin after one entry was rewritten");
  base = tod_ns_total - 3_000;
  reg_write(R_SG_BASE_NS, 32'(base % 1_000_000_000));
  reg_write(R_SG_SEC_LO, 32'(base / 1_000_000_000));
  request_change(base, 7_000, 9, g, ivl);
  stream(0, 20, 64, 300, 40, 0, 7);
  wait_idle();
  check_list(3, 9, g, ivl, "oper after a change of one entry");
  check_list(2, 9, g, ivl, "admin after a change of one entry");

  // A list of one entry
  g[0] = 32'h0000_0002;
  base = tod_ns_total - 10_000;
  program_list(1, 3_000, base, g, ivl);
  request_change(base, 3_000, 1, g, ivl);
  stream(1, 10, 64, 300, 41, 0, 7);
  wait_idle();
  gate_check_on = 0;
  if (gate_checked < 1000) fail("gate schedule barely checked");
endtask

// Table 2 (admin) or 3 (oper) against the entries that were written
task automatic check_list(int table_id, int len, bit [31:0] g[64], longint ivl[64], string what);
  logic [31:0] v;
  for (int i = 0; i < len; i++) begin
    tbl_cmd(table_id, i, 0, 0);
    reg_read(R_TBL_DATA + 0, v);
    if (v != g[i]) fail($sformatf("%s: entry %0d gates %08x, wrote %08x", what, i, v, g[i]));
    reg_read(R_TBL_DATA + 4, v);
    if (v != 32'(ivl[i]))
      fail($sformatf("%s: entry %0d interval %0d, wrote %0d", what, i, v, ivl[i]));
  end
endtask

task automatic test_tod_set(longint base);
  longint    new_tod;
  bit [31:0] hold;
  gate_check_on = 0;
  @(negedge clk);
  new_tod       = tod_ns_total + 64'd3_000_000_123;
  tod_set_value = new_tod;
  tod_set_req   = 1'b1;
  @(posedge clk);
  @(posedge clk);
  hold = u_dut.gates;
  // Restart at the first cycle start after the ToD two cycles after tod_set
  sg_old.valid = 0;
  sg_cur.swap_at = swap_time(base, sg_cur.cycle_ns, new_tod + 32);
  if (trace) $display("tb_psf: %0d tod set to %0d, restart at %0d", cycle, new_tod, sg_cur.swap_at);
  while (tod_ns_total < sg_cur.swap_at) begin
    @(posedge clk);
    if (u_dut.gates != hold)
      fail($sformatf(
           "gates %08x changed from %08x while the list restarts (hold %0d run %0d)",
           u_dut.gates,
           hold,
           u_dut.u_sgate.hold_r,
           u_dut.u_sgate.running_r
           ));
  end
  @(posedge clk);
  @(posedge clk);
  gate_check_on = 1;
endtask

// ===========================================================================
// Admin writes during a pending change
// ===========================================================================

// A write that must be refused with err
task automatic refused(logic [11:0] addr, logic [31:0] wdata, string what);
  logic [31:0] v;
  bit          err;
  reg_access(1'b1, addr, wdata, v, err);
  if (!err) fail($sformatf("%s: write while a change is pending answered without err", what));
endtask

task automatic test_sg_admin();
  bit [31:0] g[64];
  bit [31:0] g_other[64];
  longint    ivl[64];
  longint    base;
  logic [31:0] v;
  bit          err;
  use_sched_gates = 1;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'h0000_000F);
  gate_check_on = 1;

  for (int i = 0; i < 64; i++) begin
    g[i]       = 32'h1 << i;
    g_other[i] = 32'hA5A5_0000 | 32'(i);
    ivl[i]     = 1500 + 16 * i;
  end
  base = tod_ns_total - 777_008;
  program_list(5, 12_000, base, g, ivl);
  request_change(base, 12_000, 5, g, ivl);

  // Pending: every admin write is refused and changes nothing
  reg_read(R_SG_CTRL, v);
  if (v[1:0] != 2'b11) fail($sformatf("SG_CTRL reads %0x while a change is pending", v));
  reg_write(R_TBL_DATA + 0, g_other[0]);
  reg_write(R_TBL_DATA + 4, 32'(ivl[0] + 320));
  refused(R_TBL_CMD, 32'(0) | (32'(2) << 8) | (32'(1) << 12), "admin entry 0");
  refused(R_TBL_CMD, 32'(3) | (32'(2) << 8) | (32'(1) << 12), "admin entry 3");
  refused(R_SG_STATES, 32'h0000_F000, "SG_ADMIN_STATES");
  refused(R_SG_LEN, 32'd2, "SG_ADMIN_LEN");
  refused(R_SG_CYCLE, 32'd3_000, "SG_ADMIN_CYCLE");
  refused(R_SG_BASE_NS, 32'd5, "SG_ADMIN_BASE_NS");
  refused(R_SG_SEC_LO, 32'd99, "SG_ADMIN_SEC_LO");
  refused(R_SG_SEC_HI, 32'd1, "SG_ADMIN_SEC_HI");
  reg_read(R_SG_STATES, v);
  if (v != 32'h0000_000F) fail($sformatf("SG_ADMIN_STATES %08x after a refused write", v));
  reg_read(R_SG_LEN, v);
  if (v != 32'd5) fail($sformatf("SG_ADMIN_LEN %0d after a refused write", v));
  reg_read(R_SG_CYCLE, v);
  if (v != 32'd12_000) fail($sformatf("SG_ADMIN_CYCLE %0d after a refused write", v));
  reg_read(R_SG_BASE_NS, v);
  if (v != 32'(base % 1_000_000_000)) fail($sformatf("SG_ADMIN_BASE_NS %0d after a refused write", v));
  reg_read(R_SG_SEC_LO, v);
  if (v != 32'(base / 1_000_000_000)) fail($sformatf("SG_ADMIN_SEC_LO %0d after a refused write", v));
  reg_read(R_SG_SEC_HI, v);
  if (v != 0) fail($sformatf("SG_ADMIN_SEC_HI %0d after a refused write", v));
  check_list(2, 5, g, ivl, "admin while pending");
  if (tod_ns_total >= sg_cur.swap_at) fail("sg_admin: the swap came before the refused writes");

  // The swapped list is the one written before the request
  while (tod_ns_total < sg_cur.swap_at + 30_000) @(negedge clk);
  reg_read(R_SG_CTRL, v);
  if (v[1]) fail("SG_CTRL.CHANGE still set after the swap");
  check_list(3, 5, g, ivl, "oper after refused writes");
  check_list(2, 5, g, ivl, "admin after refused writes");
  reg_read(R_SG_OPER + 4, v);
  if (v != 32'd5) fail($sformatf("SG_OPER_LEN %0d", v));
  reg_read(R_SG_OPER + 8, v);
  if (v != 32'd12_000) fail($sformatf("SG_OPER_CYCLE %0d", v));

  // After the swap the same writes are taken again
  reg_write(R_TBL_DATA + 0, g_other[0]);
  reg_write(R_TBL_DATA + 4, 32'(ivl[0] + 320));
  reg_access(1'b1, R_TBL_CMD, 32'(0) | (32'(2) << 8) | (32'(1) << 12), v, err);
  if (err) fail("admin entry 0 refused after the swap");
  g[0]   = g_other[0];
  ivl[0] = ivl[0] + 320;
  check_list(2, 5, g, ivl, "admin after a write that followed the swap");
  reg_write(R_SG_LEN, 32'd5);
  gate_check_on = 0;
endtask

// ===========================================================================
// Swap while the entry after the current one is being read
// ===========================================================================

// Value of the new list that may be shown at offset off from its swap. An
// entry shorter than 48 ns may be shown until 48 ns after its start.
function automatic bit short_allowed(bit [31:0] value, longint off, bit [31:0] g[64],
                                     longint ivl[64], int len);
  longint start;
  start = 0;
  for (int i = 0; i < len; i++) begin
    longint stop;
    stop = (i == len - 1) ? 64'h7FFF_FFFF_FFFF : start + ivl[i];
    if (value == g[i] && off >= start && (off < stop || off < start + 48)) return 1;
    start = stop;
  end
  return 0;
endfunction

task automatic test_sg_short();
  bit [31:0] g_old[64];
  bit [31:0] g_new[64];
  longint    ivl_old[64];
  longint    ivl_new[64];
  longint    base;
  longint    t_prev;
  int        seen;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);

  // Old list: entry 1 starts 16 ns before every cycle start, so that the
  // read of entry 2 is issued in the cycle of the swap
  g_old   = '{default: 0};
  ivl_old = '{default: 0};
  g_new   = '{default: 0};
  ivl_new = '{default: 0};
  g_old[0] = 32'h0000_0001;
  g_old[1] = 32'h0000_0002;
  g_old[2] = 32'h0000_0004;
  ivl_old[0] = 9_984;
  ivl_old[1] = 8;
  ivl_old[2] = 8;
  base = (tod_ns_total / 16) * 16 - 2_000_000;
  reg_write(R_SG_CTRL, 32'h1);
  program_list(3, 10_000, base, g_old, ivl_old);
  request_change(base, 10_000, 3, g_old, ivl_old);
  while (tod_ns_total < sg_cur.swap_at + 25_000) @(negedge clk);

  // New list of the same base and cycle, first entry 16 ns
  for (int i = 0; i < 4; i++) begin
    g_new[i]   = 32'h100 << i;
    ivl_new[i] = (i == 0) ? 16 : 2_000;
  end
  program_list(4, 10_000, base, g_new, ivl_new);
  request_change(base, 10_000, 4, g_new, ivl_new);

  // Gates of each cycle against the ToD of the cycle before
  seen = 0;
  t_prev = tod_ns_total;
  while (tod_ns_total < sg_cur.swap_at + 3_000) begin
    @(posedge clk);
    if (t_prev >= sg_cur.swap_at) begin
      seen++;
      if (!short_allowed(u_dut.gates, t_prev - sg_cur.swap_at, g_new, ivl_new, 4))
        fail($sformatf("sg_short: gates %08x at %0d ns after the swap", u_dut.gates,
                       t_prev - sg_cur.swap_at));
    end
    t_prev = tod_ns_total;
  end
  if (seen < 100) fail("sg_short: the swap was not reached");
  reg_write(R_SG_CTRL, 32'h0);
  sg_change_pending = 1'b0;
endtask

// ===========================================================================
// Stream gate list corners
// ===========================================================================

task automatic tbl_cmd_strb(int table_id, int index, logic [3:0] strb, output bit err);
  int waited;
  @(negedge clk);
  reg_req       = '0;
  reg_req.valid = 1'b1;
  reg_req.write = 1'b1;
  reg_req.addr  = R_TBL_CMD;
  reg_req.wdata = 32'(index) | (32'(table_id) << 8);
  reg_req.strb  = strb;
  @(negedge clk);
  reg_req = '0;
  waited  = 1;
  while (!reg_rsp.ready && waited <= REG_BOUND) begin
    @(negedge clk);
    waited++;
  end
  if (!reg_rsp.ready) fail("TBL_CMD with a partial strobe not answered");
  err = reg_rsp.err;
endtask

task automatic test_sg_cover();
  bit [31:0]   g[64];
  bit [31:0]   g_two[64];
  bit [31:0]   g_three[64];
  longint      ivl[64];
  longint      ivl_three[64];
  longint      base;
  logic [31:0] v;
  bit          err;
  int          reads_old;
  int          reads_new;
  use_sched_gates = 1;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'h0000_0F0F);
  gate_check_on = 1;

  // 64 entries of 200 ns in a cycle of 10 us, so the cycle cuts entry 50 on
  for (int i = 0; i < 64; i++) begin
    g[i]   = $urandom;
    ivl[i] = 200;
  end
  base = tod_ns_total - 5_000_016;
  program_list(64, 10_000, base, g, ivl);
  request_change(base, 10_000, 64, g, ivl);
  while (tod_ns_total < sg_cur.swap_at + 25_000) @(negedge clk);
  check_list(3, 64, g, ivl, "oper list of 64");
  reg_read(R_IRQ_STATUS, v);
  if (!v[1]) fail("IRQ_STATUS.SWAP not set after a swap");
  reg_write(R_IRQ_STATUS, 32'h2);
  reg_read(R_IRQ_STATUS, v);
  if (v[1]) fail("IRQ_STATUS.SWAP not cleared");

  // Length 0 and a cycle of 800 ns, taken as 1 and 1,000 ns, with list
  // reads while the swap happens
  g_two     = g;
  g_two[0]  = ~g[0];
  base      = tod_ns_total - 123_456;
  program_list(1, 800, base, g_two, ivl);
  reg_write(R_SG_LEN, 32'd0);
  request_change(base, 1_000, 1, g_two, ivl);
  reads_old = 0;
  reads_new = 0;
  while (tod_ns_total < sg_cur.swap_at + 1_000) begin
    longint issued;
    issued = tod_ns_total;
    tbl_cmd(3, 0, 0, 0);
    reg_read(R_TBL_DATA + 0, v);
    if (v == g[0]) reads_old++;
    else if (v == g_two[0]) reads_new++;
    else fail($sformatf("oper entry 0 reads %08x during the swap", v));
    if (v == g[0] && issued > sg_cur.swap_at + 32) fail("oper entry 0 old after the swap");
    tbl_cmd(2, 0, 0, 0);
    reg_read(R_TBL_DATA + 0, v);
    if (v != g_two[0]) fail($sformatf("admin entry 0 reads %08x during the swap", v));
  end
  if (reads_old == 0 || reads_new == 0)
    fail($sformatf("list reads %0d old and %0d new around the swap", reads_old, reads_new));
  reg_read(R_SG_OPER + 4, v);
  if (v != 32'd1) fail($sformatf("SG_OPER_LEN %0d for an admin length of 0", v));
  reg_read(R_SG_OPER + 8, v);
  if (v != 32'd1_000) fail($sformatf("SG_OPER_CYCLE %0d for an admin cycle of 800", v));

  // ToD set while a change is pending: the gates hold until the new swap
  for (int i = 0; i < 64; i++) begin
    g_three[i]   = 32'h0100_0000 << (i % 8);
    ivl_three[i] = 700;
  end
  base = tod_ns_total + 20_000;
  program_list(4, 3_000, base, g_three, ivl_three);
  request_change(base, 3_000, 4, g_three, ivl_three);
  test_tod_set(base);
  while (tod_ns_total < sg_cur.swap_at + 10_000) @(negedge clk);
  reg_read(R_STATUS, v);
  if (v[2:1] != 2'b10) fail($sformatf("STATUS %0x after the swap that followed a ToD set", v));

  // ENABLE cleared with a change pending: admin states at once, no swap
  base = tod_ns_total - 40_000;
  reg_write(R_SG_BASE_NS, 32'(base % 1_000_000_000));
  reg_write(R_SG_SEC_LO, 32'(base / 1_000_000_000));
  request_change(base, 3_000, 4, g_three, ivl_three);
  gate_check_on = 0;
  reg_write(R_SG_CTRL, 32'h0);
  sg_cur.valid      = 0;
  sg_old.valid      = 0;
  sg_change_pending = 0;
  repeat (3) @(negedge clk);
  gate_check_on = 1;
  repeat (1_500) @(negedge clk);
  reg_read(R_STATUS, v);
  if (v[2:1] != 2'b00) fail($sformatf("STATUS %0x after ENABLE was cleared", v));
  reg_read(R_SG_CTRL, v);
  if (v != 0) fail($sformatf("SG_CTRL %0x after ENABLE was cleared", v));
  reg_read(R_SG_OPER, v);
  if (v != 32'h0000_0F0F) fail($sformatf("SG_OPER_STATES %08x after ENABLE was cleared", v));
  gate_check_on = 0;

  // Error answers
  tbl_cmd_strb(2, 0, 4'h3, err);
  if (!err) fail("TBL_CMD with strobe 3 answered without err");
  reg_access(1'b1, R_TBL_CMD, 32'(3) << 8 | 32'(1) << 12, v, err);
  if (!err) fail("write of table 3 answered without err");
  reg_access(1'b1, R_TBL_CMD, 32'(5) << 8, v, err);
  if (!err) fail("table 5 answered without err");
endtask

// ===========================================================================
// PASSING_SDU against the maximum SDU, the gate and the meter
// ===========================================================================

task automatic test_sdu_count();
  // MATCHING, PASSING, NOT_PASSING, PASSING_SDU, NOT_PASSING_SDU, RED
  int expect_cnt[6][6] = '{
      '{5, 5, 0, 0, 0, 0},  // MAX_SDU 0, gate open
      '{5, 0, 5, 5, 0, 0},  // MAX_SDU set, gate closed
      '{5, 5, 0, 5, 0, 5},  // MAX_SDU set, red at the meter
      '{5, 0, 5, 0, 0, 0},  // MAX_SDU 0, gate closed
      '{5, 5, 0, 0, 5, 0},  // MAX_SDU exceeded at the end
      '{5, 5, 0, 5, 0, 0}  // MAX_SDU set, passed
  };
  int len[6] = '{100, 100, 100, 100, 200, 100};
  logic [31:0] v;
  check_counters = 0;
  reg_write(R_SG_STATES, 32'h0000_0001);
  write_meter(40, 0, 0, 0, 0, 1'b0, 1'b0, 1'b0);
  write_filter(80, flt(1, 1, 0, 0, 0, 0, 0, 0));
  write_filter(81, flt(1, 1, 0, 1, 1500, 0, 0, 0));
  write_filter(82, flt(1, 1, 0, 0, 1500, 1, 40, 0));
  write_filter(83, flt(1, 1, 0, 1, 0, 0, 0, 0));
  write_filter(84, flt(1, 1, 0, 0, 150, 0, 0, 0));
  write_filter(85, flt(1, 1, 0, 0, 1500, 0, 0, 0));
  for (int f = 0; f < 6; f++) stream(f, 5, len[f], len[f], 80 + f, 0, 7);
  wait_idle();
  for (int f = 0; f < 6; f++) begin
    tbl_cmd(4, 80 + f, 0, 1);
    for (int k = 0; k < 6; k++) begin
      reg_read(R_TBL_DATA + 12'(4 * k), v);
      if (int'(v) != expect_cnt[f][k])
        fail($sformatf("sdu_count: filter %0d counter %0d is %0d, expected %0d", 80 + f, k, v,
                       expect_cnt[f][k]));
    end
  end
endtask

// ===========================================================================
// Meters idle past the wrap of the cycle count
// ===========================================================================

localparam longint COUNT_SPAN = 64'd1 << 48;
localparam longint AGE_SPAN = 64'd1 << 46;

// Moves the meter cycle count on, as if the meters had been idle that long
task automatic skip_cycles(longint skip, int meters[$]);
  longint now;
  @(negedge clk);
  now = longint'(u_dut.u_meter.cycle_r);
  u_dut.u_meter.cycle_r = 48'((now + skip) % COUNT_SPAN);
  foreach (meters[i]) model_skip(meters[i], skip);
  if (trace) $display("tb_psf: %0d cycle count %0d moved on by %0d", cycle, now, skip);
endtask

// The bucket rule of the specification over n cycles without charges
function automatic void model_skip(int m, longint n);
  longint s;
  longint o;
  longint cbs;
  longint ebs;
  // Keeps the products within 64 bits. Any rate of at least 1 fills the
  // widest bucket from its lowest value in far fewer cycles.
  if (n > (64'd1 << 40)) n = 64'd1 << 40;
  cbs = m_mtr[m].cbs * ONE_BYTE;
  ebs = m_mtr[m].ebs * ONE_BYTE;
  s = m_mtr[m].c + n * m_mtr[m].cir;
  o = (m_mtr[m].cf && s > cbs) ? s - cbs : 0;
  m_mtr[m].c = (s > cbs) ? cbs : s;
  s = m_mtr[m].e + n * m_mtr[m].eir + o;
  m_mtr[m].e = (s > ebs) ? ebs : s;
endfunction

// A meter read returns whole bytes as of a cycle between request and answer
task automatic check_buckets(int m, string what);
  logic [31:0] v;
  longint      c_lo;
  longint      e_lo;
  c_lo = m_mtr[m].c;
  e_lo = m_mtr[m].e;
  tbl_cmd(1, m, 0, 0);
  reg_read(R_TBL_DATA + 16, v);
  if (longint'(signed'(v)) < (c_lo >>> 12) || longint'(signed'(v)) > (m_mtr[m].c >>> 12))
    fail($sformatf("%s: C of meter %0d reads %0d, expected %0d to %0d", what, m,
                   signed'(v), c_lo >>> 12, m_mtr[m].c >>> 12));
  reg_read(R_TBL_DATA + 20, v);
  if (longint'(signed'(v)) < (e_lo >>> 12) || longint'(signed'(v)) > (m_mtr[m].e >>> 12))
    fail($sformatf("%s: E of meter %0d reads %0d, expected %0d to %0d", what, m,
                   signed'(v), e_lo >>> 12, m_mtr[m].e >>> 12));
endtask

task automatic test_idle();
  longint start;
  longint now;
  longint c_low;
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);

  // Both buckets emptied at the lowest rates, then idle for over 2^48 cycles
  write_meter(9, 1, 0, 1000, 800, 1'b1, 1'b0, 1'b0);
  write_filter(50, flt(1, 1, 0, 0, 0, 1, 9, 0));
  used_sh = '{50};
  stream(0, 6, 500, 500, 50, 0, 7);
  wait_idle();
  if (m_mtr[9].c >= ONE_BYTE || m_mtr[9].e >= ONE_BYTE) fail("idle: meter 9 not emptied");
  start = longint'(u_dut.u_meter.cycle_r);
  for (int k = 0; k < 4; k++) begin
    now = longint'(u_dut.u_meter.cycle_r);
    skip_cycles((((now / AGE_SPAN) + 1) * AGE_SPAN - 4 - now + COUNT_SPAN) % COUNT_SPAN, '{9});
    repeat (10) @(negedge clk);
  end
  // Back to just after the last write, so that the wrapped count is small
  now = longint'(u_dut.u_meter.cycle_r);
  skip_cycles((start + 2000 - now + COUNT_SPAN) % COUNT_SPAN, '{9});
  repeat (10) @(negedge clk);
  check_buckets(9, "idle past the wrap");
  if (m_mtr[9].c != 1000 * ONE_BYTE || m_mtr[9].e != 800 * ONE_BYTE)
    fail("idle: model of meter 9 not full");
  stream(0, 4, 400, 400, 50, 0, 7);
  wait_idle();

  // C far below zero, then idle for more than 2^32 cycles but not full
  write_meter(8, 1, 0, (1 << 20) - 1, 0, 1'b0, 1'b0, 1'b0);
  write_filter(51, flt(1, 1, 0, 0, 0, 1, 8, 0));
  used_sh.push_back(51);
  for (int l = 0; l < LANES; l++) begin
    automatic int ll = l;
    fork
      stream(ll, 62, 2000, 2000, 51, 0, 7);
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  c_low = m_mtr[8].c;
  $display("tb_psf: idle C of meter 8 at %0d units", c_low);
  if (c_low > -(64'd3 << 20)) fail("idle: meter 8 not emptied far enough");
  // Leaves the bucket 512 bytes short of full
  skip_cycles(((64'd1 << 32) - ONE_BYTE) - (64'd1 << 21) - c_low, '{8});
  repeat (10) @(negedge clk);
  check_buckets(8, "idle for more than 2^32 cycles");
  stream(1, 4, 200, 200, 51, 0, 7);
  wait_idle();
endtask

// ===========================================================================
// Reset in mid-traffic
// ===========================================================================

task automatic test_reset();
  logic [31:0] v;
  bit          err;
  random_filters();
  fork
    random_traffic(9'h1FF, 6, 64, 400);
    begin
      repeat (700) @(negedge clk);
      start_reset(5);
    end
  join_any
  disable fork;
  for (int l = 0; l < LANES; l++) begin
    drv_beat[l]   = '0;
    drv_lkp[l]    = '0;
    lane_busy[l]  = 0;
    lk_out[l]     = 0;
    lk_want[l]    = -1;
    lk_req_nxt[l] = 0;
  end
  lkp_ev.delete();
  // A register access in the first cycle after reset
  reg_access(1'b0, R_STATUS, '0, v, err);
  if (err || v[0]) fail("STATUS in the first cycle after reset");
  wait_init();
  check_counters = 1;
  random_filters();
  random_traffic(9'h1FF, 8, 64, 400);
endtask

// ===========================================================================
// Frames that end before a late decision on one lane
// ===========================================================================

localparam int ENDED_CBS = 50000;

longint ended_spent[int];

// Three frames back to back on one lane. The first decision is requested
// late cycles after the first beat, and the next two follow it two cycles
// apart, so the frames behind it can end before their own decisions.
task automatic ended_burst(int lane, int late, int len[3], int sh[3]);
  int s[3];
  int start;
  int beats;
  int req;
  int at;
  start = 0;
  at    = late;
  for (int k = 0; k < 3; k++) begin
    s[k]                  = new_frame(lane, len[k], 1'b1, sh[k], 0);
    frames[s[k]].lkp_delay = 1;
    beats                 = (len[k] + 1) / 2;
    req                   = start + ((len[k] > MIN_FRAME) ? MIN_FRAME / 2 - 1 : beats - 1);
    if (k > 0) at += 2;
    if (len[k] >= MIN_FRAME && at <= req)
      fail($sformatf("ended: decision %0d requested before its frame", k));
    frames[s[k]].dec_delay = at - req;
    start += beats + IFG_CYCLES;
  end
  for (int k = 0; k < 3; k++) send_frame(s[k]);
  wait_idle();

  // Charges from the specification: the whole length of every passed frame
  for (int k = 0; k < 3; k++) begin
    m_filter_t f;
    f = m_flt[sh[k]];
    if (len[k] >= MIN_FRAME && (f.max_sdu == 0 || len[k] <= f.max_sdu))
      ended_spent[f.meter] += len[k];
  end
endtask

// Three frames of one stream on a lane, each decided `gap` cycles after the
// lookup answer of the frame behind it, so that each decision meets the
// lookup of a later frame of its own stream
task automatic lagging_stream(int lane, int sh, int gap);
  int s[3];
  int start[3];
  int req;
  int at;
  int last;
  last = 0;
  for (int k = 0; k < 3; k++) begin
    s[k] = new_frame(lane, 66 + 2 * k, 1'b1, sh, 0);
    frames[s[k]].lkp_delay = 1;
    start[k] = (k == 0) ? 0 : start[k-1] + (64 + 2 * k) / 2 + IFG_CYCLES;
  end
  for (int k = 0; k < 3; k++) begin
    req = start[k] + MIN_FRAME / 2 - 1;
    at  = (k < 2) ? start[k+1] + 9 + gap : last + 3;
    frames[s[k]].dec_delay = at - req;
    last = at;
  end
  for (int k = 0; k < 3; k++) send_frame(s[k]);
  wait_idle();
  for (int k = 0; k < 3; k++) ended_spent[m_flt[sh].meter] += 66 + 2 * k;
endtask

// Last beat of the third frame of a burst, counted from the first beat
function automatic int ended_last(int len[3]);
  return (len[0] + 1) / 2 + (len[1] + 1) / 2 + (len[2] + 1) / 2 + 2 * IFG_CYCLES - 1;
endfunction

task automatic test_ended();
  logic [31:0] v;
  int          len[3];
  int          sh[3];
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  ended_spent.delete();
  used_sh.delete();
  for (int m = 20; m < 30; m++) begin
    write_meter(m, 0, 0, ENDED_CBS, 0, 1'b0, 1'b0, 1'b0);
    ended_spent[m] = 0;
  end

  // Three lengths, each at its own maximum SDU, so that a length charged to
  // or checked against another frame's filter changes the outcome
  write_filter(60, flt(1, 1, 0, 0, 100, 1, 20, 0));
  write_filter(61, flt(1, 1, 0, 0, 80, 1, 21, 0));
  write_filter(62, flt(1, 1, 0, 0, 64, 1, 22, 0));
  used_sh = '{60, 61, 62};
  len = '{100, 80, 64};
  sh  = '{60, 61, 62};
  ended_burst(2, ended_last(len) + 5, len, sh);

  // A Delay_Resp decided 31 cycles after byte 64, then runts of two bytes
  // and one byte. The runts take no decision, so the stream of the two-byte
  // runt, whose filter would block it, stays unblocked.
  write_filter(64, flt(1, 1, 0, 0, 70, 1, 24, 0));
  write_filter(65, flt(1, 1, 0, 0, 1, 1, 25, 1));
  write_filter(66, flt(1, 1, 0, 0, 1, 1, 26, 0));
  used_sh = '{60, 61, 62, 64, 65, 66};
  len = '{70, 2, 1};
  sh  = '{64, 65, 66};
  ended_burst(5, MIN_FRAME / 2 - 1 + 31, len, sh);

  // First decision swept across the last beat of the third frame, so that a
  // decision meets the end of a later frame. The short frames are not looked
  // up, so the first decision finds its slot loaded.
  write_filter(67, flt(1, 1, 0, 0, 100, 1, 27, 0));
  write_filter(68, flt(1, 1, 0, 0, 16, 1, 28, 0));
  write_filter(69, flt(1, 1, 0, 0, 10, 1, 29, 0));
  used_sh = '{60, 61, 62, 64, 65, 66, 67, 68, 69};
  len = '{100, 16, 10};
  sh  = '{67, 68, 69};
  for (int d = -3; d <= 3; d++) ended_burst(7, ended_last(len) + d, len, sh);

  // A lane of one metered stream whose decisions trail the lookups of its
  // later frames holds no decision for a refetch
  write_filter(70, flt(1, 1, 0, 0, 0, 1, 20, 0));
  used_sh = '{60, 61, 62, 64, 65, 66, 67, 68, 69, 70};
  stalls  = 0;
  for (int gap = 0; gap <= 6; gap++) lagging_stream(3, 70, gap);
  if (stalls != 0) fail($sformatf("ended: one stream held its decisions %0d cycles", stalls));

  // Buckets, exact because no meter refills
  for (int m = 20; m < 30; m++) begin
    tbl_cmd(1, m, 0, 0);
    reg_read(R_TBL_DATA + 16, v);
    if (longint'(signed'(v)) != ENDED_CBS - ended_spent[m])
      fail($sformatf("ended: C of meter %0d reads %0d, expected %0d", m, signed'(v),
                     ENDED_CBS - ended_spent[m]));
    check_buckets(m, "ended");
  end
  reg_read(R_BLOCKED + 12'd8, v);
  if (v[2:0] != 3'b000) fail($sformatf("ended: BLOCKED of filters 64 to 66 is %03b", v[2:0]));

  // The stimulus reached the cases it was made for
  if (lane_ended_max[2] < 3 || lane_ended_max[5] < 1 || lane_ended_max[7] < 1)
    fail($sformatf("ended: at most %0d, %0d and %0d frames ended before their decisions",
                   lane_ended_max[2], lane_ended_max[5], lane_ended_max[7]));
  if (ended_meets == 0) fail("ended: no decision met the end of a later frame");
  $display("tb_psf: ended meets %0d", ended_meets);
endtask

// ===========================================================================
// Runts between frames that end before their decisions
// ===========================================================================

// A frame of 65 to 127 bytes, a runt of each length from 1 to 63 bytes and a
// frame of 100 bytes on one lane, with the first decision near the end of the
// last frame. The runt takes no decision, so each decision must be checked
// and charged with the length of its own frame.
task automatic test_runts();
  logic [31:0] v;
  int          len[3];
  int          sh[3];
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  ended_spent.delete();
  for (int m = 30; m < 33; m++) begin
    write_meter(m, 0, 0, ENDED_CBS, 0, 1'b0, 1'b0, 1'b0);
    ended_spent[m] = 0;
  end
  write_filter(72, flt(1, 1, 0, 0, 1, 1, 31, 1));
  write_filter(73, flt(1, 1, 0, 0, 100, 1, 32, 0));
  used_sh = '{71, 72, 73};
  for (int r = 1; r < MIN_FRAME; r++) begin
    len = '{MIN_FRAME + r, r, 100};
    sh  = '{71, 72, 73};
    write_filter(71, flt(1, 1, 0, 0, len[0], 1, 30, 0));
    ended_burst(r % LANES, ended_last(len) + r % 7 - 3, len, sh);
  end

  for (int m = 30; m < 33; m++) begin
    tbl_cmd(1, m, 0, 0);
    reg_read(R_TBL_DATA + 16, v);
    if (longint'(signed'(v)) != ENDED_CBS - ended_spent[m])
      fail($sformatf("runts: C of meter %0d reads %0d, expected %0d", m, signed'(v),
                     ENDED_CBS - ended_spent[m]));
    check_buckets(m, "runts");
  end
  reg_read(R_BLOCKED + 12'd8, v);
  if (v[8]) fail("runts: filter 72 blocked by a runt");
  for (int l = 0; l < LANES; l++) begin
    if (lane_ended_max[l] < 2)
      fail($sformatf("runts: lane %0d had at most %0d frames ended before their decisions", l,
                     lane_ended_max[l]));
  end
endtask

// ===========================================================================
// Dispatch and final checks
// ===========================================================================

// Gate and meter change while admission keeps a decision waiting
task automatic test_dec_hold();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'h0000_00FF);
  write_filter(40, flt(1, 1, 0, 3, 0, 0, 0, 0));
  write_meter(7, 16384, 4096, 60000, 20000, 1'b0, 1'b0, 1'b0);
  write_filter(41, flt(1, 1, 0, 4, 0, 1, 7, 0));
  used_sh = '{40, 41};
  for (int i = 0; i < 8; i++) begin
    dec_ready_pct = 0;
    fork
      send(0, 100, 1'b1, (i < 4) ? 40 : 41, 0);
    join_none
    wait (dec_in.valid);
    repeat (4) @(negedge clk);
    reg_write(R_SG_STATES, i[0] ? 32'h0000_00FF : 32'h0000_00E7);
    repeat (8) @(negedge clk);
    dec_ready_pct = 100;
    wait_idle();
  end
endtask

// Admission holds its ready low from before each decision until well after
// its frame ends. The decision must be offered while ready is low and keep the
// gate, IPV and length outcome of its first offer, while the gate closes, the
// IPV changes and the frame grows past MAX_SDU before the take. The frame is
// then ended by o_sdu_err at its last beat.
task automatic test_dec_offer();
  int offered;
  check_counters = 1;
  reg_write(R_SG_STATES, 32'h0000_0020);
  reg_write(R_SG_IPV, 32'h0000_0000);
  write_filter(42, flt(1, 1, 0, 5, 90, 0, 0, 0));
  write_filter(43, flt(1, 1, 0, 5, 0, 0, 0, 0));
  used_sh = '{42, 43};
  offered = 0;
  for (int i = 0; i < 8; i++) begin
    int waited;
    dec_ready_pct = 0;
    fork
      send(2, 100, 1'b1, i[0] ? 43 : 42, 1);
    join_none
    waited = 0;
    while (!dec_out.valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (dec_out.valid) offered++;
    reg_write(R_SG_STATES, i[1] ? 32'h0000_0000 : 32'h0000_0020);
    reg_write(R_SG_IPV, i[1] ? 32'h00D0_0000 : 32'h0000_0000);
    repeat (30) @(negedge clk);
    reg_write(R_SG_STATES, 32'h0000_0020);
    reg_write(R_SG_IPV, i[2] ? 32'h00E0_0000 : 32'h0000_0000);
    dec_ready_pct = 100;
    wait_idle();
  end
  if (offered != 8) fail($sformatf("%0d of 8 decisions offered while admission was not ready", offered));
endtask

task automatic run_test(string name);
  case (name)
    "filters":   test_filters();
    "meters":    test_meters();
    "line_rate": test_line_rate();
    "regs":      test_regs();
    "sched":     test_sched();
    "reset":     test_reset();
    "idle":      test_idle();
    "ended":     test_ended();
    "runts":     test_runts();
    "sg_admin":  test_sg_admin();
    "sg_short":  test_sg_short();
    "sdu_count": test_sdu_count();
    "sg_cover":  test_sg_cover();
    "alternate": test_alternate();
    "churn":     test_churn();
    "runt_churn": test_runt_churn();
    "runt_late": test_runt_late();
    "runt_least": test_runt_least();
    "host_lookup": test_host_lookup();
    "dec_hold":  test_dec_hold();
    "dec_offer": test_dec_offer();
    default:     fail($sformatf("unknown test %s", name));
  endcase
endtask

task automatic final_checks();
  logic [31:0] v;
  for (int l = 0; l < LANES; l++) begin
    if (seen_sgate[l] != m_evt_sgate[l] || seen_meter[l] != m_evt_meter[l] ||
        seen_sdu[l] != m_evt_sdu[l]) begin
      fail($sformatf(
           "lane %0d events sgate %0d/%0d meter %0d/%0d sdu %0d/%0d",
           l,
           seen_sgate[l],
           m_evt_sgate[l],
           seen_meter[l],
           m_evt_meter[l],
           seen_sdu[l],
           m_evt_sdu[l]
           ));
    end
  end
  if (check_counters) begin
    foreach (used_sh[i]) begin
      int sh;
      sh = used_sh[i];
      tbl_cmd(4, sh, 0, 1);
      for (int k = 0; k < 6; k++) begin
        reg_read(R_TBL_DATA + 12'(4 * k), v);
        if (int'(v) != m_cnt[sh][k]) begin
          fail($sformatf("filter %0d counter %0d is %0d, expected %0d", sh, k, v, m_cnt[sh][k]));
        end
        m_cnt[sh][k] = 0;
      end
      tbl_cmd(4, sh, 0, 0);
      reg_read(R_TBL_DATA + 0, v);
      if (v != 0) fail($sformatf("filter %0d MATCHING not cleared", sh));
    end
  end
endtask
