// Permission check of one access against both stages of a cached translation.
module hs_l1_perm
  import hs_pkg::*;
(
    input  access_e i_access,
    input  logic    i_priv_s,
    input  logic    i_sum,
    input  logic    i_mxr,
    input  logic    i_vs_mxr,
    input  logic    i_hlvx,
    input  logic    i_v,
    input  logic    i_s1_paged,
    input  logic    i_g_paged,
    input  perm_t   i_s1_perm,
    input  perm_t   i_g_perm,
    output logic    o_s1_deny,
    output logic    o_g_deny
);

  logic is_fetch;
  logic is_write;
  logic is_hlvx;
  logic s1_priv_ok;
  logic s1_access_ok;
  logic g_access_ok;

  assign is_fetch = (i_access == ACCESS_FETCH);
  assign is_write = (i_access == ACCESS_STORE) || (i_access == ACCESS_AMO);
  assign is_hlvx  = i_hlvx && (i_access == ACCESS_LOAD);

  // FIRST STAGE
  always_comb begin
    if (!i_priv_s) begin
      s1_priv_ok = i_s1_perm.u;
    end else if (i_s1_perm.u) begin
      s1_priv_ok = !is_fetch && i_sum;
    end else begin
      s1_priv_ok = 1'b1;
    end

    if (is_fetch || is_hlvx) begin
      s1_access_ok = i_s1_perm.x;
    end else if (is_write) begin
      s1_access_ok = i_s1_perm.w;
    end else begin
      s1_access_ok = i_s1_perm.r || (i_s1_perm.x && (i_mxr || (i_v && i_vs_mxr)));
    end
  end

  // G STAGE
  // Every guest access is checked as a user access in the G stage.
  always_comb begin
    if (is_fetch || is_hlvx) begin
      g_access_ok = i_g_perm.x;
    end else if (is_write) begin
      g_access_ok = i_g_perm.w;
    end else begin
      g_access_ok = i_g_perm.r || (i_g_perm.x && i_mxr);
    end
  end

  assign o_s1_deny = i_s1_paged && !(s1_priv_ok && s1_access_ok);
  assign o_g_deny  = i_g_paged && !(i_g_perm.u && g_access_ok);

endmodule
