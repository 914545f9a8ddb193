// PTE decode and the encoding checks that fault every access.
module hs_walk_pte_check
  import hs_pkg::*;
  import hs_walk_pkg::*;
(
  input  logic   [ XLEN-1:0] i_pte,
  input  level_e             i_level,
  input  logic               i_g_stage,
  output logic               o_fault,
  output logic               o_pointer,  // valid non-leaf
  output logic   [PPN_W-1:0] o_ppn,
  output perm_t              o_perm,
  output logic               o_global
);

  localparam int unsigned PPN_LSB = 10;
  localparam int unsigned RESERVED_LSB = 54;
  localparam int unsigned RESERVED_W = XLEN - RESERVED_LSB;

  // FIELDS
  logic valid;
  logic read;
  logic write;
  logic execute;
  logic user;
  logic accessed;
  logic dirty;
  logic reserved;

  assign valid    = i_pte[0];
  assign read     = i_pte[1];
  assign write    = i_pte[2];
  assign execute  = i_pte[3];
  assign user     = i_pte[4];
  assign o_global = i_pte[5];
  assign accessed = i_pte[6];
  assign dirty    = i_pte[7];
  assign o_ppn    = i_pte[PPN_LSB+:PPN_W];
  assign reserved = |i_pte[RESERVED_LSB+:RESERVED_W];

  // CHECKS
  logic bad_encoding;
  logic leaf_shape;
  logic bad_pointer;
  logic bad_leaf;
  logic misaligned;

  assign bad_encoding = !valid || (!read && write) || reserved;
  assign leaf_shape   = read || execute;
  assign bad_pointer  = dirty || accessed || user || (i_level == LEVEL_4K);
  assign misaligned   = |(o_ppn & level_low_mask(i_level));
  assign bad_leaf     = misaligned || !accessed || (i_g_stage && !user);

  assign o_fault      = bad_encoding || (leaf_shape ? bad_leaf : bad_pointer);
  assign o_pointer    = !o_fault && !leaf_shape;

  assign o_perm.r     = read;
  assign o_perm.w     = write && dirty;
  assign o_perm.x     = execute;
  assign o_perm.u     = user;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_pte)) begin
      assert (!(o_pointer && (read || execute)))
      else $error("a leaf PTE decodes as a pointer");
    end
  end
`endif

endmodule
