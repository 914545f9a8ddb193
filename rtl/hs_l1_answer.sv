// Answer of one lookup from a cached entry or a fill: permission checks, fault selection and frame.
module hs_l1_answer
  import hs_pkg::*;
(
    input logic [TAG_W-1:0] i_tag,
    input access_e i_access,
    input logic i_priv_s,
    input logic i_sum,
    input logic i_mxr,
    input logic i_vs_mxr,
    input logic i_hlvx,
    input logic i_v,
    input mode_e i_s1_mode,
    input mode_e i_g_mode,
    input logic [VPN_W-1:0] i_vpn,
    input logic [PAGE_OFFSET_W-1:0] i_offset,
    input walk_result_t i_result,
    input logic i_from_walk,  // clear for a cached entry or an L2 hit
    output lookup_rsp_t o_answer,
    output logic o_refetch  // G-stage denial that only a walk can report
);

  logic             s1_deny;
  logic             g_deny;
  logic [PPN_W-1:0] low_mask;
  logic [GPA_W-1:0] access_gpa;

  hs_l1_perm u_perm (
      .i_access  (i_access),
      .i_priv_s  (i_priv_s),
      .i_sum     (i_sum),
      .i_mxr     (i_mxr),
      .i_vs_mxr  (i_vs_mxr),
      .i_hlvx    (i_hlvx),
      .i_v       (i_v),
      .i_s1_paged(i_s1_mode != MODE_BARE),
      .i_g_paged (i_v && (i_g_mode != MODE_BARE)),
      .i_s1_perm (i_result.xlate.s1_perm),
      .i_g_perm  (i_result.xlate.g_perm),
      .o_s1_deny (s1_deny),
      .o_g_deny  (g_deny)
  );

  assign low_mask   = PPN_W'(~level_vpn_mask(i_result.xlate.level));
  assign access_gpa = {i_result.gpa[GPA_W-1:PAGE_OFFSET_W], i_offset};

  // FAULT SELECTION
  always_comb begin
    o_answer     = '0;
    o_answer.tag = i_tag;
    o_refetch    = 1'b0;

    if (i_result.fault != FAULT_NONE) begin
      if (i_result.s1_perm_valid && s1_deny) begin
        o_answer.fault = FAULT_PAGE;
      end else begin
        o_answer.fault = i_result.fault;
        if (i_result.fault == FAULT_GUEST_PAGE) begin
          o_answer.implicit = i_result.implicit;
          o_answer.gpa      = i_result.implicit ? i_result.gpa : access_gpa;
        end
      end
    end else if (s1_deny) begin
      o_answer.fault = FAULT_PAGE;
    end else if (g_deny) begin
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
