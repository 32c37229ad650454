// =============================================================================
// zt_gcl_open.sv : open time per class from the fetched window
// =============================================================================

module zt_gcl_open
  import zt_pkg::*;
  import zt_gcl_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input gtime_t             i_now,
  input slot_t  [WIN-1:0]   i_slot,
  input logic   [WIN_W-1:0] i_count,
  input logic               i_pop,

  output logic [NUM_TC-1:0][OPEN_W-1:0] o_open_left
);

  // Runs are taken one cycle early from three starting slots, because the
  // window may shift in both cycles. The grant picks the run of the slot that
  // is present then.
  logic [WIN-1:0][OPEN_W-1:0]             left;
  logic [    2:0][NUM_TC-1:0][OPEN_W-1:0] run;
  logic [    2:0][NUM_TC-1:0][OPEN_W-1:0] run_r;
  logic                                   pop_r;

  always_comb begin
    for (int k = 0; k < WIN; k++) begin
      left[k] = (WIN_W'(k) < i_count) ? time_left(i_slot[k].finish, i_now) : '0;
    end
    for (int o = 0; o < 3; o++) begin
      for (int c = 0; c < NUM_TC; c++) begin
        logic open;
        open      = 1'b1;
        run[o][c] = '0;
        for (int k = o; k < WIN; k++) begin
          if (open && WIN_W'(k) < i_count && i_slot[k].gates[c]) begin
            run[o][c] = left[k];
          end else begin
            open = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      pop_r <= 1'b0;
    end else begin
      run_r <= run;
      pop_r <= i_pop;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_TC; c++) begin
      case ({
        pop_r, i_pop
      })
        2'b00:   o_open_left[c] = run_r[0][c];
        2'b11:   o_open_left[c] = run_r[2][c];
        default: o_open_left[c] = run_r[1][c];
      endcase
    end
  end

endmodule
