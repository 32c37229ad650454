// =============================================================================
// tb_psf_lookup.svh : late lookup answers, runts and host frames
// =============================================================================

localparam int LATE_PAIRS = 10;
localparam int LATE_SH = 160;
localparam int LATE_METER = 70;
localparam int HOLD_BOUND = 3;

// Pins of every lane, which must all be cleared once the lanes are idle
logic [LANES-1:0] pins_left;

for (genvar l = 0; l < LANES; l++) begin : g_pins
  assign pins_left[l] = (u_dut.g_pin[l].u_pin.pin_vld_r != '0);
end

task automatic lookup_end_checks(string name);
  if (stall_max > HOLD_BOUND)
    fail($sformatf("%s: a decision held %0d cycles, bound %0d", name, stall_max, HOLD_BOUND));
  if (pins_left != '0) fail($sformatf("%s: pins left on lanes %09b", name, pins_left));
  $display("tb_psf: %s held cycles %0d longest hold %0d", name, stalls, stall_max);
endtask

// A runt of 20 bytes whose lookup is answered 16 cycles after its request,
// so after its end, then a frame of 64 bytes that starts RUNT_GAP cycles
// after the runt's last beat, whose request waits in the parser for the
// runt's answer and whose own answer also takes 16 cycles. The frame's
// decision comes 35 cycles after its first beat, the earliest the parser and
// arbiter allow. The eight MAC lanes start two cycles apart so that the
// answers stay within 16 cycles, and the charges of all frames and the runts'
// meters share one meter. Every decision must be held at most 3 cycles, and
// every pin cleared at the end. Case runt_late starts the frame 4 cycles
// after the runt, and case runt_least 2 cycles after, the least gap at the
// MAC's output.
task automatic test_runt_late();
  runt_late_run("runt_late", 4);
endtask

task automatic test_runt_least();
  runt_late_run("runt_least", 2);
endtask

task automatic runt_late_run(string name, int runt_gap);
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  used_sh.delete();
  write_meter(LATE_METER, 4096, 0, 500_000, 0, 1'b0, 1'b0, 1'b0);
  for (int sh = LATE_SH; sh < LATE_SH + 8 * 6; sh++) begin
    write_filter(sh, flt(1, 1, 0, 0, 0, 1, LATE_METER, 0));
    used_sh.push_back(sh);
  end
  stalls    = 0;
  stall_max = 0;
  for (int l = 0; l < HOST_PORT; l++) begin
    automatic int ll = l;
    fork
      begin
        repeat (2 * ll) @(negedge clk);
        for (int i = 0; i < LATE_PAIRS; i++) begin
          int s;
          s = new_frame(ll, 20, 1'b1, LATE_SH + 6 * ll + 2 + (i % 4), 0);
          frames[s].lkp_delay = 16;
          frames[s].gap       = runt_gap - 1;
          send_frame(s);
          s = new_frame(ll, MIN_FRAME + 2 * int'($urandom_range(0, 8)), 1'b1,
                        LATE_SH + 6 * ll + (i % 2), 0);
          frames[s].lkp_delay = 16;
          frames[s].dec_delay = 4;
          frames[s].gap       = 3;
          send_frame(s);
        end
      end
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  lookup_end_checks(name);
endtask

// Host frames with and without a lookup (LOOKUP 1 and 0), back to back,
// while the MAC lanes send runts and frames with answers up to 16 cycles
// after their requests. A frame without a lookup has no stream handle.
task automatic test_host_lookup();
  check_counters = 1;
  reg_write(R_SG_STATES, 32'hFFFF_FFFF);
  used_sh.delete();
  for (int m = 0; m < 4; m++) begin
    write_meter(LATE_METER + m, 4096, 0, 500_000, 0, 1'b0, 1'b0, 1'b0);
  end
  for (int sh = LATE_SH; sh < LATE_SH + 9 * 6; sh++) begin
    write_filter(sh, flt(1, 1, 0, 0, 0, (sh % 3) != 0, LATE_METER + sh % 4, 0));
    used_sh.push_back(sh);
  end
  stalls    = 0;
  stall_max = 0;
  for (int l = 0; l < LANES; l++) begin
    automatic int ll = l;
    fork
      begin
        repeat (3 * ll) @(negedge clk);
        for (int i = 0; i < 40; i++) begin
          int  s;
          int  len;
          bit  runt;
          bit  none;
          none = (ll == HOST_PORT) && ($urandom_range(0, 2) == 0);
          runt = (ll != HOST_PORT) && ($urandom_range(0, 2) != 0);
          len  = runt ? int'($urandom_range(1, MIN_FRAME - 1)) :
                        int'($urandom_range(MIN_FRAME, 2 * MIN_FRAME));
          s = new_frame(ll, len, !none, LATE_SH + 6 * ll + int'($urandom_range(0, 5)), 0);
          frames[s].no_lookup = none;
          frames[s].lkp_delay = int'($urandom_range(1, 14));
          frames[s].dec_delay = int'($urandom_range(4, 60));
          frames[s].gap       = (ll == HOST_PORT) ? 0 : 3;
          send_frame(s);
        end
      end
    join_none
  end
  #1;
  while (lane_sum() != 0) @(negedge clk);
  wait_idle();
  lookup_end_checks("host_lookup");
endtask
