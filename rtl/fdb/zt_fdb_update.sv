// =============================================================================
// zt_fdb_update.sv : set compare and update for one table operation
// =============================================================================

module zt_fdb_update
  import zt_pkg::*;
  import zt_fdb_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The pipeline record also carries the issue-side fields rmw and lane.
  input  fdb_op_t             i_op,
  /* verilator lint_on UNUSEDSIGNAL */
  input  fdb_line_t           i_line,
  output fdb_line_t           o_line,
  output logic                o_we,
  output logic [FDB_WAYS-1:0] o_match,
  output logic                o_learn_new,
  output logic                o_learn_refused,
  output logic [2:0]          o_removed,
  output lkp_rsp_t            o_lkp_rsp,
  output tbl_rsp_t            o_tbl_rsp
);

  // ===========================================================================
  // Way compare
  // ===========================================================================

  logic [FDB_WAYS-1:0]   match;
  logic [FDB_WAYS-1:0]   learned;
  logic                  hit;
  logic                  any_free;
  logic [WAY_W-1:0]      hit_way;
  logic [WAY_W-1:0]      free_way;
  logic [WAY_W-1:0]      target_way;
  fdb_entry_t            hit_entry;
  fdb_entry_t            new_entry;
  logic [NUM_BPORTS-1:0] learn_mask;

  always_comb begin
    for (int w = 0; w < FDB_WAYS; w++) begin
      match[w]   = i_line[w].valid && (i_line[w].mac == i_op.mac) && (i_line[w].vid == i_op.vid);
      learned[w] = i_line[w].valid && !i_line[w].is_static;
    end
  end

  always_comb begin
    hit      = |match;
    any_free = 1'b0;
    hit_way  = '0;
    free_way = '0;
    for (int w = FDB_WAYS - 1; w >= 0; w--) begin
      if (match[w]) begin
        hit_way = WAY_W'(w);
      end
      if (!i_line[w].valid) begin
        free_way = WAY_W'(w);
        any_free = 1'b1;
      end
    end
  end

  assign hit_entry  = i_line[hit_way];
  assign target_way = hit ? hit_way : free_way;
  assign learn_mask = NUM_BPORTS'(1) << i_op.port;
  assign o_match    = match;

  // ===========================================================================
  // Table bus read data
  // ===========================================================================

  function automatic logic [127:0] entry_rdata(input fdb_entry_t entry, input logic found);
    logic [127:0] rdata;
    rdata        = '0;
    rdata[47:0]  = entry.mac;
    rdata[59:48] = entry.vid;
    rdata[68:60] = entry.port_mask;
    rdata[69]    = entry.is_static;
    rdata[70]    = entry.valid;
    rdata[71]    = entry.sh_valid;
    rdata[79:72] = entry.sh;
    rdata[81:80] = entry.age;
    rdata[127]   = found;
    return rdata;
  endfunction

  // ===========================================================================
  // New line and results
  // ===========================================================================

  always_comb begin
    o_line          = i_line;
    o_we            = 1'b0;
    o_learn_new     = 1'b0;
    o_learn_refused = 1'b0;
    o_removed       = '0;
    o_lkp_rsp       = '0;
    o_tbl_rsp       = '0;
    new_entry       = '0;

    if (i_op.valid) begin
      unique case (i_op.op)

        // Lookup from a lane
        OP_LOOKUP: begin
          o_lkp_rsp.valid = 1'b1;
          if (hit && !i_op.blind) begin
            o_lkp_rsp.hit       = 1'b1;
            o_lkp_rsp.port_mask = hit_entry.port_mask;
            o_lkp_rsp.sh_valid  = hit_entry.sh_valid;
            o_lkp_rsp.sh        = hit_entry.sh;
          end
        end

        // Source learn
        OP_LEARN: begin
          new_entry.valid     = 1'b1;
          new_entry.mac       = i_op.mac;
          new_entry.vid       = i_op.vid;
          new_entry.port_mask = learn_mask;
          if (hit) begin
            if (!hit_entry.is_static) begin
              o_line[hit_way] = new_entry;
              o_we            = 1'b1;
            end
          end else if (any_free) begin
            o_line[free_way] = new_entry;
            o_we             = 1'b1;
            o_learn_new      = 1'b1;
          end else begin
            o_learn_refused = 1'b1;
          end
        end

        // Aging step on one set
        OP_AGE: begin
          for (int w = 0; w < FDB_WAYS; w++) begin
            if (learned[w]) begin
              if (i_line[w].age >= AGE_W'(AGE_MAX)) begin
                o_line[w] = '0;
                o_removed = o_removed + 1'b1;
              end else begin
                o_line[w].age = i_line[w].age + 1'b1;
              end
            end
          end
          o_we = |learned;
        end

        // Software command
        OP_TABLE: begin
          o_tbl_rsp.done = 1'b1;
          unique case (i_op.tbl_op)
            TOP_INSERT: begin
              new_entry.valid     = 1'b1;
              new_entry.is_static = 1'b1;
              new_entry.mac       = i_op.mac;
              new_entry.vid       = i_op.vid;
              new_entry.port_mask = i_op.port_mask;
              new_entry.sh_valid  = i_op.sh_valid;
              new_entry.sh        = i_op.sh;
              if (hit || any_free) begin
                o_line[target_way] = new_entry;
                o_we               = 1'b1;
              end else begin
                o_tbl_rsp.err = 1'b1;
              end
            end
            TOP_LOOKUP: begin
              if (hit) begin
                o_tbl_rsp.rdata = entry_rdata(hit_entry, 1'b1);
              end
            end
            TOP_DELETE: begin
              if (hit) begin
                o_tbl_rsp.rdata = entry_rdata(hit_entry, 1'b1);
                o_line[hit_way] = '0;
                o_we            = 1'b1;
              end
            end
            TOP_READ: begin
              o_tbl_rsp.rdata = entry_rdata(i_line[i_op.way], i_line[i_op.way].valid);
            end
            default: begin
              o_tbl_rsp.err = 1'b1;
            end
          endcase
        end

        default: ;
      endcase
    end
  end

endmodule
