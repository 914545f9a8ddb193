// Answer of one lookup from a cached entry or a fill: fault selection and frame, after the permission check.
module hs_l1_answer
  import hs_pkg::*;
(
    input logic [TAG_W-1:0] i_tag,
    input logic i_s1_deny,  // from hs_l1_perm
    input logic i_g_deny,
    input logic [VPN_W-1:0] i_vpn,
    input logic [PAGE_OFFSET_W-1:0] i_offset,
    input walk_result_t i_result,
    input logic i_from_walk,  // clear for a cached entry or an L2 hit
    output lookup_rsp_t o_answer,
    output logic o_refetch  // G-stage denial that only a walk can report
);

  logic [VPN_W-1:0] vpn_low_mask;
  logic [PPN_W-1:0] low_mask;
  logic [GPA_W-1:0] access_gpa;

  // Where a fault stopped matters only to fence coverage
  logic unused_fault_stop;
  assign unused_fault_stop = ^{i_result.fault_g_stage, i_result.fault_level, i_result.fault_s1_leaf};

  // Inverted at VPN width, because a cast would widen the operand first
  // and set the frame bits above the VPN.
  assign vpn_low_mask = ~level_vpn_mask(i_result.xlate.level);
  assign low_mask     = PPN_W'(vpn_low_mask);
  assign access_gpa   = {i_result.gpa[GPA_W-1:PAGE_OFFSET_W], i_offset};

  // FAULT SELECTION
  always_comb begin
    o_answer     = '0;
    o_answer.tag = i_tag;
    o_refetch    = 1'b0;

    if (i_result.fault != FAULT_NONE) begin
      if (i_result.s1_perm_valid && i_s1_deny) begin
        o_answer.fault = FAULT_PAGE;
      end else begin
        o_answer.fault = i_result.fault;
        if (i_result.fault == FAULT_GUEST_PAGE) begin
          o_answer.implicit = i_result.implicit;
          o_answer.gpa      = i_result.implicit ? i_result.gpa : access_gpa;
        end
      end
    end else if (i_s1_deny) begin
      o_answer.fault = FAULT_PAGE;
    end else if (i_g_deny) begin
      if (i_from_walk) begin
        o_answer.fault = FAULT_GUEST_PAGE;
        o_answer.gpa   = access_gpa;
      end else begin
        o_refetch = 1'b1;
      end
    end else begin
      o_answer.ppn = (i_result.xlate.ppn & ~low_mask) | (PPN_W'(i_vpn) & low_mask);
    end
  end

endmodule
