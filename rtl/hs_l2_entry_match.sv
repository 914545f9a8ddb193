// Hit of one cached translation for a lookup or fill tag.
module hs_l2_entry_match
  import hs_pkg::VPN_W, hs_pkg::entry_tag_t, hs_pkg::level_e, hs_pkg::level_vpn_mask;
(
  input  entry_tag_t i_key,
  input  entry_tag_t i_tag,
  input  level_e     i_level,
  input  logic       i_global,
  output logic       o_match
);

  logic [VPN_W-1:0] vpn_mask;
  logic             vpn_match;
  logic             context_match;

  assign vpn_mask = level_vpn_mask(i_level);
  assign vpn_match = ((i_key.vpn ^ i_tag.vpn) & vpn_mask) == '0;
  assign context_match = (i_key.v == i_tag.v)
      && (i_key.vs_bare == i_tag.vs_bare)
      && (i_key.vmid == i_tag.vmid)
      && (i_global || (i_key.asid == i_tag.asid));
  assign o_match = vpn_match && context_match;

endmodule
