// One walk step: checks the returned PTE and computes the next read or the result.
module hs_walk_step
  import hs_pkg::*;
  import hs_walk_pkg::*;
(
    input  walk_state_t i_state,
    input  pte_beat_t   i_beat,
    output step_out_t   o_step
);

  localparam logic [PAGE_OFFSET_W-1:0] PAGE_ZERO = '0;
  localparam logic [PTE_OFFSET_W-1:0] PTE_ZERO = '0;

  // PTE CHECK
  logic               g_check;
  level_e             check_level;
  logic               pte_fault;
  logic               pte_pointer;
  logic   [PPN_W-1:0] pte_ppn;
  perm_t              pte_perm;
  logic               pte_global;

  assign g_check     = (i_state.phase == PHASE_G);
  assign check_level = g_check ? i_state.g_level : i_state.s1_level;

  hs_walk_pte_check u_pte_check (
      .i_pte    (i_beat.data),
      .i_level  (check_level),
      .i_g_stage(g_check),
      .o_fault  (pte_fault),
      .o_pointer(pte_pointer),
      .o_ppn    (pte_ppn),
      .o_perm   (pte_perm),
      .o_global (pte_global)
  );

  // ADDRESSES
  logic [PPN_W-1:0] vpn_page;
  logic [GPA_W-1:0] g_current;  // guest physical address under G translation
  logic [PPN_W-1:0] g_page;
  logic [PPN_W-1:0] g_low;
  logic [PPN_W-1:0] s1_low;
  logic [PPN_W-1:0] g_leaf_page;
  logic [PPN_W-1:0] s1_leaf_page;

  assign vpn_page     = PPN_W'(i_state.vpn);
  assign g_current    = i_state.g_final ? {i_state.gpn, PAGE_ZERO} : i_state.s1_addr;
  assign g_page       = g_current[PAGE_OFFSET_W+:PPN_W];
  assign g_low        = level_low_mask(i_state.g_level);
  assign s1_low       = level_low_mask(i_state.s1_level);
  assign g_leaf_page  = (pte_ppn & ~g_low) | (g_page & g_low);
  assign s1_leaf_page = (pte_ppn & ~s1_low) | (vpn_page & s1_low);

  // STEP
  walk_state_t             next;
  logic                    read;
  logic                    g_start;
  logic                    g_final;
  logic        [GPA_W-1:0] g_gpa;
  fault_e                  fault;
  logic                    fault_implicit;
  logic        [GPA_W-1:0] fault_gpa;
  logic                    done;
  logic        [PPN_W-1:0] done_page;
  logic                    done_g_paged;
  level_e                  done_g_level;
  perm_t                   done_g_perm;
  logic                    s1_checked;
  logic                    s1_pointer;
  logic                    s1_global_leaf;

  always_comb begin
    next           = i_state;
    read           = 1'b0;
    g_start        = 1'b0;
    g_final        = 1'b0;
    g_gpa          = '0;
    fault          = FAULT_NONE;
    fault_implicit = 1'b0;
    fault_gpa      = '0;
    done           = 1'b0;
    done_page      = '0;
    done_g_paged   = 1'b0;
    done_g_level   = LEVEL_4K;
    done_g_perm    = '1;
    s1_checked     = 1'b0;
    s1_pointer     = 1'b0;
    s1_global_leaf = 1'b0;

    case (i_state.phase)
      PHASE_START: begin
        next.s1_leaf       = 1'b0;
        next.s1_leaf_level = LEVEL_4K;
        next.s1_perm       = '1;
        next.is_global     = 1'b0;
        if (i_state.ctx.s1_mode == MODE_BARE) begin
          next.gpn = vpn_page;
          if (i_state.ctx.v) begin
            g_start = 1'b1;
            g_final = 1'b1;
            g_gpa   = {vpn_page, PAGE_ZERO};
          end else begin
            done      = 1'b1;
            done_page = vpn_page;
          end
        end else begin
          next.s1_level = mode_top_level(i_state.ctx.s1_mode);
          next.s1_addr = {
            i_state.ctx.s1_root, page_index(vpn_page[INDEXED_W-1:0], next.s1_level), PTE_ZERO
          };
          if (i_state.ctx.v) begin
            g_start = 1'b1;
            g_gpa   = next.s1_addr;
          end else begin
            read         = 1'b1;
            next.phase   = PHASE_S1;
            next.rd_addr = next.s1_addr;
          end
        end
      end

      PHASE_S1: begin
        s1_checked = 1'b1;
        if (i_beat.error) begin
          fault = FAULT_ACCESS;
        end else if (pte_fault) begin
          fault = FAULT_PAGE;
        end else if (pte_pointer) begin
          s1_pointer     = 1'b1;
          next.is_global = i_state.is_global || pte_global;
          next.s1_level  = level_e'(i_state.s1_level - 1'b1);
          next.s1_addr   = {pte_ppn, page_index(vpn_page[INDEXED_W-1:0], next.s1_level), PTE_ZERO};
          if (i_state.ctx.v) begin
            g_start = 1'b1;
            g_gpa   = next.s1_addr;
          end else begin
            read         = 1'b1;
            next.rd_addr = next.s1_addr;
          end
        end else begin
          s1_global_leaf     = i_state.is_global || pte_global;
          next.is_global     = s1_global_leaf;
          next.s1_leaf       = 1'b1;
          next.s1_leaf_level = i_state.s1_level;
          next.s1_perm       = pte_perm;
          next.gpn           = s1_leaf_page;
          if (i_state.ctx.v) begin
            g_start = 1'b1;
            g_final = 1'b1;
            g_gpa   = {s1_leaf_page, PAGE_ZERO};
          end else begin
            done      = 1'b1;
            done_page = s1_leaf_page;
          end
        end
      end

      default: begin
        if (i_beat.error) begin
          fault = FAULT_ACCESS;
        end else if (pte_fault) begin
          fault          = FAULT_GUEST_PAGE;
          fault_implicit = !i_state.g_final;
          fault_gpa      = g_current;
        end else if (pte_pointer) begin
          read         = 1'b1;
          next.g_level = level_e'(i_state.g_level - 1'b1);
          next.rd_addr = {pte_ppn, page_index(g_page[INDEXED_W-1:0], next.g_level), PTE_ZERO};
        end else if (i_state.g_final) begin
          done         = 1'b1;
          done_page    = g_leaf_page;
          done_g_paged = 1'b1;
          done_g_level = i_state.g_level;
          done_g_perm  = pte_perm;
        end else if (!pte_perm.r) begin
          // A VS-stage table read is a load at the G stage, and MXR never applies to it.
          fault          = FAULT_GUEST_PAGE;
          fault_implicit = 1'b1;
          fault_gpa      = g_current;
        end else begin
          read         = 1'b1;
          next.phase   = PHASE_S1;
          next.rd_addr = {g_leaf_page, i_state.s1_addr[PAGE_OFFSET_W-1:0]};
        end
      end
    endcase

    // G-STAGE START
    // The range check sits here so that a pointer, a leaf or the root that
    // leaves the G-stage width faults before any G-stage read.
    if (g_start) begin
      next.g_final = g_final;
      if (i_state.ctx.g_mode == MODE_BARE) begin
        if (g_final) begin
          done      = 1'b1;
          done_page = g_gpa[PAGE_OFFSET_W+:PPN_W];
        end else begin
          read         = 1'b1;
          next.phase   = PHASE_S1;
          next.rd_addr = g_gpa;
        end
      end else if ((i_state.ctx.g_mode == MODE_SV39) ? (|g_gpa[GPA_W-1:SV39X4_GPA_W])
                                                      : (|g_gpa[GPA_W-1:SV48X4_GPA_W])) begin
        fault          = FAULT_GUEST_PAGE;
        fault_implicit = !g_final;
        fault_gpa      = g_gpa;
      end else begin
        read = 1'b1;
        next.phase = PHASE_G;
        next.g_level = mode_top_level(i_state.ctx.g_mode);
        next.rd_addr = (i_state.ctx.g_mode == MODE_SV39)
                     ? {i_state.ctx.g_root[PPN_W-1:2], g_gpa[SV39X4_GPA_W-1-:G_ROOT_VPN_W], PTE_ZERO}
                     : {i_state.ctx.g_root[PPN_W-1:2], g_gpa[SV48X4_GPA_W-1-:G_ROOT_VPN_W], PTE_ZERO};
      end
    end
  end

  // RESULT
  logic   s1_paged;
  logic   final_g;  // the fault belongs to the final G-stage translation
  logic   s1_leaf;  // a first-stage leaf or invalid PTE
  logic   settles;
  level_e done_level;
  level_e fault_level;
  logic   fault_g_stage;

  assign s1_paged = (i_state.ctx.s1_mode != MODE_BARE);
  assign s1_leaf = s1_checked && !s1_pointer;
  assign final_g = g_start ? g_final : (g_check && i_state.g_final);
  assign settles = (i_state.phase != PHASE_START) && (done || (fault != FAULT_NONE) || s1_leaf);

  // FAULT POSITION
  // A paged first stage stops at the PTE of next.s1_level: the one read, the
  // one whose address the G stage failed, or the leaf. A Bare first stage
  // stops at the G-stage PTE read, or at the G-stage root when the address
  // is out of range before any read.
  assign fault_g_stage = g_check || (fault == FAULT_GUEST_PAGE);

  // FAULT OWNER
  // A first-stage PTE decides a fault when it is the PTE that failed or the
  // leaf that chose a final address the G stage failed. An implicit fault,
  // a G-stage fault of a table read and a fault under a Bare first stage
  // are decided by G-stage PTEs or by pointers, which no address fence
  // covers. A fault keeps the global bit of the first-stage PTEs read so far,
  // as the walk's own snoop judges it.
  logic fault_s1_leaf;
  logic fault_global;

  assign fault_s1_leaf = s1_leaf || (s1_paged && final_g);
  assign fault_global  = s1_paged && next.is_global;

  always_comb begin
    if (s1_paged) begin
      fault_level = next.s1_level;
    end else if (g_check) begin
      fault_level = i_state.g_level;
    end else begin
      fault_level = mode_top_level(i_state.ctx.g_mode);
    end
  end

  always_comb begin
    if (!s1_paged) begin
      done_level = done_g_paged ? done_g_level : LEVEL_4K;
    end else if (done_g_paged) begin
      done_level = level_min(next.s1_leaf_level, done_g_level);
    end else begin
      done_level = next.s1_leaf_level;
    end
  end

  always_comb begin
    o_step                = '0;
    o_step.state          = next;
    o_step.settles        = settles;
    o_step.s1_global_leaf = s1_global_leaf || ((fault != FAULT_NONE) && fault_global);
    o_step.stops          = s1_leaf || (fault != FAULT_NONE);
    o_step.g_entry        = g_check && !i_beat.error && !pte_fault;
    o_step.g_leaf         = !pte_pointer;
    o_step.g_level        = i_state.g_level;
    o_step.g_gpn          = g_page[VPN_W-1:0];
    o_step.pte            = i_beat.data;
    if (fault != FAULT_NONE) begin
      o_step.finish                 = 1'b1;
      o_step.result.fault           = fault;
      o_step.result.fault_g_stage   = fault_g_stage;
      o_step.result.fault_level     = fault_level;
      o_step.result.implicit        = fault_implicit;
      o_step.result.gpa             = fault_gpa;
      o_step.result.fault_s1_leaf   = fault_s1_leaf;
      o_step.result.s1_perm_valid   = final_g;
      o_step.result.xlate.s1_perm   = final_g ? next.s1_perm : '0;
      o_step.result.xlate.is_global = fault_global;
    end else if (done) begin
      o_step.finish                   = 1'b1;
      o_step.result.gpa               = i_state.ctx.v ? {next.gpn, PAGE_ZERO} : '0;
      o_step.result.xlate.level       = done_level;
      o_step.result.xlate.guest_level = s1_paged ? next.s1_leaf_level : done_level;
      o_step.result.xlate.is_global   = next.is_global;
      o_step.result.xlate.ppn         = done_page & ~level_low_mask(done_level);
      o_step.result.xlate.s1_perm     = next.s1_perm;
      o_step.result.xlate.g_perm      = done_g_perm;
    end else begin
      o_step.read = read;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_state) && !$isunknown(i_beat)) begin
      assert (!(fault != FAULT_NONE && done))
      else $error("a step both faults and finishes");
    end
  end
`endif

endmodule
