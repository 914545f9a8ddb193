// Invalidation snoop of one walk context.
module hs_walk_snoop
  import hs_pkg::*;
  import hs_walk_pkg::*;
(
    input  logic                i_inv_valid,
    input  fence_t              i_fence,
    input  logic                i_busy,
    input  logic                i_v,
    input  mode_e               i_s1_mode,
    input  logic   [ASID_W-1:0] i_asid,
    input  logic   [VMID_W-1:0] i_vmid,
    input  logic   [ VPN_W-1:0] i_vpn,
    input  phase_e              i_phase,
    input  level_e              i_s1_level,
    input  logic                i_s1_leaf,
    input  level_e              i_s1_leaf_level,
    input  logic                i_is_global,
    output logic                o_overtake,
    output logic                o_pend_any,       // compare again when the PTE is checked
    output logic                o_pend_asid,      // the same, for a fence that names the ASID
    output logic                o_pend_space      // ASID fence without address, decided at the leaf
);

  // SCOPE
  logic vmid_match;
  logic asid_match;
  logic s1_paged;
  logic s1_scope;
  logic g_scope;

  assign vmid_match = !i_fence.has_vmid || (i_fence.vmid == i_vmid);
  assign asid_match = !i_fence.has_asid || (i_fence.asid == i_asid);
  assign s1_paged = (i_s1_mode != MODE_BARE);
  assign g_scope = (i_fence.kind == FENCE_HFENCE_GVMA) && i_v && vmid_match;
  assign s1_scope   = s1_paged && asid_match
                   && (((i_fence.kind == FENCE_SFENCE_VMA) && !i_v)
                    || ((i_fence.kind == FENCE_HFENCE_VVMA) && i_v && vmid_match));

  // ADDRESS COMPARE
  // Only the VPN bits of the walk's mode are compared, so a fence address
  // that is not canonical still matches conservatively.
  logic [VPN_W-1:0] fence_vpn;
  logic [VPN_W-1:0] mode_mask;
  logic [VPN_W-1:0] differ;
  logic             leaf_match;
  logic             read_match;

  assign fence_vpn = i_fence.addr[PAGE_OFFSET_W+:VPN_W];
  assign mode_mask  = (i_s1_mode == MODE_SV48) ? VPN_W'((64'd1 << SV48_VPN_W) - 1)
                                                         : VPN_W'((64'd1 << SV39_VPN_W) - 1);
  assign differ = (fence_vpn ^ i_vpn) & mode_mask;
  assign leaf_match = ~|(differ & level_vpn_mask(i_s1_leaf_level));
  assign read_match = ~|(differ & level_vpn_mask(i_s1_level));

  // DECISION
  logic active;
  logic holds_leaf;
  logic reads_s1;

  assign active     = i_inv_valid && i_busy;
  assign holds_leaf = i_s1_leaf && (i_phase != PHASE_START);
  assign reads_s1   = (i_phase == PHASE_S1);

  // A fence that names the ASID covers no global translation, and a global
  // pointer makes the whole walk global. Before the leaf is read the walk
  // cannot tell, so such a fence without an address is only marked and the
  // first-stage leaf check restarts the walk unless the leaf is global.
  always_comb begin
    o_overtake   = 1'b0;
    o_pend_any   = 1'b0;
    o_pend_asid  = 1'b0;
    o_pend_space = 1'b0;
    if (active && g_scope) begin
      o_overtake = 1'b1;
    end else if (active && s1_scope && holds_leaf) begin
      o_overtake = (!i_fence.has_addr || leaf_match) && !(i_fence.has_asid && i_is_global);
    end else if (active && s1_scope && !i_fence.has_addr) begin
      o_overtake   = !i_fence.has_asid;
      o_pend_space = i_fence.has_asid && !i_is_global;
    end else if (active && s1_scope && reads_s1) begin
      o_pend_any  = read_match && !i_fence.has_asid;
      o_pend_asid = read_match && i_fence.has_asid;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_inv_valid, i_busy})) begin
      assert (!(o_overtake && (o_pend_any || o_pend_asid || o_pend_space)))
      else $error("a snoop both overtakes and marks a fence pending");
      assert (!(o_pend_space && i_is_global))
      else $error("a global walk marked for an ASID fence");
    end
  end
`endif

endmodule
