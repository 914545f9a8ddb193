// Whether an invalidation covers one cached translation.
module hs_l2_fence_match
  import hs_pkg::VPN_W, hs_pkg::ASID_W, hs_pkg::VMID_W, hs_pkg::PAGE_OFFSET_W;
  import hs_pkg::fence_t, hs_pkg::level_e, hs_pkg::level_vpn_mask;
  import hs_pkg::FENCE_SFENCE_VMA, hs_pkg::FENCE_HFENCE_VVMA, hs_pkg::FENCE_HFENCE_GVMA;
(
  input  fence_t              i_fence,
  input  logic   [ VPN_W-1:0] i_vpn,
  input  logic                i_v,
  input  logic   [ASID_W-1:0] i_asid,
  input  logic   [VMID_W-1:0] i_vmid,
  input  level_e              i_level,
  input  level_e              i_guest_level,
  input  logic                i_global,
  output logic                o_covered
);

  logic   [VPN_W-1:0] fence_vpn;
  level_e             compare_level;
  logic               addr_hit;
  logic               asid_hit;
  logic               vmid_hit;

  // A V=1 entry is compared at its guest leaf size, so that every piece of a
  // guest superpage goes with one address fence.
  assign fence_vpn = i_fence.addr[PAGE_OFFSET_W+:VPN_W];
  assign compare_level = i_v ? i_guest_level : i_level;
  assign addr_hit = !i_fence.has_addr || (((fence_vpn ^ i_vpn) & level_vpn_mask(
      compare_level
  )) == '0);
  assign asid_hit = !i_fence.has_asid || (!i_global && (i_asid == i_fence.asid));
  assign vmid_hit = !i_fence.has_vmid || (i_vmid == i_fence.vmid);

  // An unknown kind covers everything, which is always safe.
  always_comb begin
    case (i_fence.kind)
      FENCE_SFENCE_VMA:  o_covered = !i_v && asid_hit && addr_hit;
      FENCE_HFENCE_VVMA: o_covered = i_v && vmid_hit && asid_hit && addr_hit;
      FENCE_HFENCE_GVMA: o_covered = i_v && vmid_hit;
      default:           o_covered = 1'b1;
    endcase
  end

endmodule
