// Whether an invalidation covers one translation or fault.
module hs_fence_cover
  import hs_pkg::*;
(
    input  fence_t              i_fence,
    input  logic   [ VPN_W-1:0] i_vpn,
    input  logic                i_v,
    input  logic   [ASID_W-1:0] i_asid,
    input  logic   [VMID_W-1:0] i_vmid,
    input  level_e              i_level,
    input  level_e              i_guest_level,
    input  logic                i_global,
    input  logic                i_fault,
    input  level_e              i_fault_level,
    input  logic                i_fault_s1_leaf = 1'b0,  // read only beside i_fault
    output logic                o_covered
);

  localparam int unsigned VPN_LSB = PAGE_OFFSET_W;
  localparam int unsigned VPN_MSB = PAGE_OFFSET_W + VPN_W - 1;

  level_e             compare_level;
  logic   [VPN_W-1:0] fence_vpn;
  logic               region_hit;
  logic               addr_hit;
  logic               asid_hit;
  logic               vmid_hit;

  // An address fence covers leaf PTEs only, so it reaches a fault only
  // through the first-stage PTE that decided it. Other faults go with fences
  // without address or with HFENCE.GVMA.
  assign compare_level = cover_level(i_v, i_level, i_guest_level, i_fault, i_fault_level);
  assign fence_vpn = i_fence.addr[VPN_MSB:VPN_LSB];
  assign region_hit = ((fence_vpn ^ i_vpn) & level_vpn_mask(compare_level)) == '0;
  assign addr_hit = region_hit && (!i_fault || i_fault_s1_leaf);
  assign asid_hit = !i_global && (i_fence.asid == i_asid);
  assign vmid_hit = !i_fence.has_vmid || (i_fence.vmid == i_vmid);

  // An unknown kind covers everything, which is always safe
  always_comb begin
    case (i_fence.kind)
      FENCE_SFENCE_VMA: begin
        o_covered = !i_v && (!i_fence.has_asid || asid_hit) && (!i_fence.has_addr || addr_hit);
      end
      FENCE_HFENCE_VVMA: begin
        o_covered = i_v && vmid_hit && (!i_fence.has_asid || asid_hit) &&
                    (!i_fence.has_addr || addr_hit);
      end
      FENCE_HFENCE_GVMA: begin
        o_covered = i_v && vmid_hit;
      end
      default: begin
        o_covered = 1'b1;
      end
    endcase
  end

endmodule
