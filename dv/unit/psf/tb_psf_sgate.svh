// =============================================================================
// tb_psf_sgate.svh : stream gate register and swap cases
// =============================================================================

// ===========================================================================
// Read-only registers
// ===========================================================================

// A write of a read-only register completes with err and changes nothing
task automatic test_sg_ro();
  logic [11:0] ro_addr[4];
  logic [31:0] first_read;
  logic [31:0] second_read;
  logic [31:0] v;
  bit          err;
  bit [31:0]   g[64];
  longint      ivl[64];
  longint      base;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'h1234_5678);
  ro_addr = '{R_STATUS, R_SG_OPER, R_SG_OPER + 4, R_SG_OPER + 8};

  // Without a list, then with one running
  for (int pass = 0; pass < 2; pass++) begin
    foreach (ro_addr[k]) begin
      reg_read(ro_addr[k], first_read);
      reg_access(1'b1, ro_addr[k], ~first_read, v, err);
      if (!err) fail($sformatf("write of read-only register %03x answered without err", ro_addr[k]));
      reg_read(ro_addr[k], second_read);
      if (second_read != first_read)
        fail($sformatf("read-only register %03x reads %08x after a write, %08x before", ro_addr[k],
                       second_read, first_read));
    end
    reg_read(R_SG_STATES, v);
    if (v != 32'h1234_5678) fail($sformatf("SG_ADMIN_STATES %08x after read-only writes", v));
    if (pass == 0) begin
      // One entry, so the oper registers hold still while they are written
      g[0]   = 32'h0F0F_0F0F;
      ivl[0] = 5_000;
      base   = tod_ns_total - 40_000;
      reg_write(R_SG_CTRL, 32'h1);
      program_list(1, 5_000, base, g, ivl);
      request_change(base, 5_000, 1, g, ivl);
      while (tod_ns_total < sg_cur.swap_at + 1_000) @(negedge clk);
      reg_read(R_STATUS, v);
      if (v[2:1] != 2'b10) fail($sformatf("STATUS %08x, the list is not running", v));
    end
  end
  reg_write(R_SG_CTRL, 32'h0);
  sg_change_pending = 1'b0;
endtask

// ===========================================================================
// Short entries around a swap
// ===========================================================================

// Whether a list may show a value at time t. An entry is in force from the
// first ToD at or after its scheduled start, and it is shown for at least
// 48 ns from then, so an entry after a stretched one starts late and is
// itself shown for at least 48 ns from its late start. The entries after it
// start late until one of them reaches its scheduled end. The cycle before
// the one of t is followed too, because its last entry may reach into it.
function automatic longint sg_grid(longint t);
  return ((t + 15) / 16) * 16;
endfunction

function automatic bit sg_may_show(m_sched_t m, bit [31:0] value, longint t);
  longint cycles;
  cycles = (t - m.swap_at) / m.cycle_ns;
  for (int back = 0; back < 2; back++) begin
    longint base;
    longint sched;
    longint shown;
    base = m.swap_at + (cycles - back) * m.cycle_ns;
    if (base < m.swap_at) break;
    sched = base;
    shown = sg_grid(base);
    for (int i = 0; i < m.len; i++) begin
      longint stop;
      longint next;
      stop  = (i == m.len - 1) ? base + m.cycle_ns : sched + m.ivl[i];
      next  = sg_grid(stop);
      if (next < shown + 48) next = shown + 48;
      if (value == m.gates[i] && t >= shown && t < next) return 1;
      sched = stop;
      shown = next;
    end
  end
  return 0;
endfunction

// Random list whose short entries (8 to 40 ns) each follow and precede an
// entry of at least 64 ns, with a first entry of first_ns when not 0
function automatic int sg_random_list(longint cycle_ns, longint first_ns, ref bit [31:0] g[64],
                                      ref longint ivl[64]);
  longint left;
  int     len;
  bit     was_short;
  left      = cycle_ns;
  len       = 0;
  was_short = 0;
  g         = '{default: 0};
  ivl       = '{default: 0};
  while (len < 12 && left > 200) begin
    longint d;
    if (len == 0 && first_ns != 0) d = first_ns;
    else if (!was_short && $urandom_range(0, 1)) d = 8 * $urandom_range(1, 5);
    else d = 64 + 8 * $urandom_range(0, 250);
    if (d >= left - 64) break;
    was_short = (d < 48);
    g[len]    = $urandom | 32'(len + 1);
    ivl[len]  = d;
    left      = left - d;
    len++;
  end
  // Last entry lasts to the end of the cycle
  g[len]   = $urandom | 32'h8000_0000;
  ivl[len] = left;
  return len + 1;
endfunction

task automatic test_sg_phase();
  bit [31:0] g[64];
  longint    ivl[64];
  longint    base;
  longint    cycle_ns;
  longint    t_prev;
  int        len;
  int        seen;
  @(negedge clk);
  sg_cur.valid = 0;
  sg_old.valid = 0;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  reg_write(R_SG_CTRL, 32'h1);

  // Base off the 16 ns grid, so that the swap meets every phase of the reads
  cycle_ns = 2_000 + 8 * $urandom_range(0, 100);
  base     = tod_ns_total - 1_000_000 + 8 * $urandom_range(0, 1);
  len      = sg_random_list(cycle_ns, 0, g, ivl);
  program_list(len, cycle_ns, base, g, ivl);
  request_change(base, cycle_ns, len, g, ivl);
  while (tod_ns_total < sg_cur.swap_at + 2 * cycle_ns) @(negedge clk);

  seen = 0;
  for (int round = 0; round < 24; round++) begin
    longint first_ns;
    first_ns = 8 * $urandom_range(1, 4);
    len      = sg_random_list(cycle_ns, first_ns, g, ivl);
    base     = base + 8 * $urandom_range(0, 3);
    program_list(len, cycle_ns, base, g, ivl);
    request_change(base, cycle_ns, len, g, ivl);
    if (trace)
      $display("tb_psf: %0d round %0d first %0d ns, swap at %0d", cycle, round, first_ns,
               sg_cur.swap_at);

    // Old list up to the swap, new list after it, each cycle against the ToD
    // of the cycle before
    t_prev = tod_ns_total;
    while (tod_ns_total < sg_cur.swap_at + cycle_ns + 200) begin
      @(posedge clk);
      if (t_prev >= sg_cur.swap_at - cycle_ns) begin
        bit ok;
        ok = (t_prev >= sg_cur.swap_at) ? sg_may_show(sg_cur, u_dut.gates, t_prev) :
             sg_may_show(sg_old, u_dut.gates, t_prev);
        seen++;
        if (!ok)
          fail($sformatf("sg_phase: round %0d gates %08x at %0d ns from the swap", round,
                         u_dut.gates, t_prev - sg_cur.swap_at));
      end
      t_prev = tod_ns_total;
    end
  end
  if (seen < 24 * 100) fail($sformatf("sg_phase: only %0d cycles checked", seen));
  reg_write(R_SG_CTRL, 32'h0);
  sg_change_pending = 1'b0;
endtask

// ===========================================================================
// Case selection
// ===========================================================================

function automatic bit sgate_case(string name);
  return (name == "sg_ro") || (name == "sg_phase");
endfunction

task automatic run_sgate_test(string name);
  case (name)
    "sg_ro":    test_sg_ro();
    "sg_phase": test_sg_phase();
    default:    fail($sformatf("unknown stream gate test %s", name));
  endcase
endtask
