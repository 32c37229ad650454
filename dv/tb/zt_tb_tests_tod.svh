// =============================================================================
// zt_tb_tests_tod.svh : time base tests after a core reset
// =============================================================================

  localparam int TOD_REG_CAP0_NS = 'h0138;
  localparam int TOD_CAP_REGS    = 6;
  localparam int TOD_IRQ_CAP     = 'h3;

  // Capture registers and their interrupt bits at reset value
  task automatic tod_check_reset_state(input string when);
    int value;
    apb_read(REG_IRQ_STATUS, value);
    if ((value & TOD_IRQ_CAP) != 0)
      tb_error($sformatf("IRQ_STATUS is 0x%08x %s, no capture edge was applied", value, when));
    for (int r = 0; r < TOD_CAP_REGS; r++) begin
      apb_read(TOD_REG_CAP0_NS + 4 * r, value);
      if (value != 0)
        tb_error($sformatf("capture register 0x%04x is 0x%08x %s, reset value 0", TOD_REG_CAP0_NS + 4 * r,
                           value, when));
    end
  endtask

  // ===========================================================================
  // tod_reset_state, about 3,000 cycles
  // ===========================================================================

  // The capture inputs stay low, so no capture may be recorded, neither after
  // the reset at start-up nor after a later core reset
  task automatic test_tod_reset_state();
    longint unsigned start = cycle;
    tb_budget(20000);
    tod_check_reset_state("after the start-up reset");
    tb_wait_cycles(100);
    tb_reset_core(8);
    tod_check_reset_state("after a core reset");
    $display("MEASURE tod_reset_state_cycles %0d", cycle - start);
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_tod_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tod_reset_state": test_tod_reset_state();
      default:           found = 1'b0;
    endcase
  endtask
