// Directed fault fills of one L2 bank against address fences inside and outside the fault's region.
module tb_l2_bank_fault
  import hs_pkg::*;
#(
  parameter string       NAME = "fault",
  parameter int unsigned SETS = 8
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_passed,
  output int   o_failed
);

  localparam int unsigned BANKS     = 4;
  localparam int unsigned HOME_BANK = 1;
  localparam int unsigned HISTORY   = BANK_HISTORY;
  localparam int unsigned WAIT_MAX  = 64;

  localparam int unsigned WAYS       = 4;
  localparam int unsigned SUPERPAGES = 4;
  localparam int unsigned MISS_DEPTH = 3;

  `include "tb_l2_bank_dut.svh"

  assign miss_ready = 1'b1;

  // CHECKS
  int                 passed;
  int                 failed;
  int                 cycle;
  logic [EPOCH_W-1:0] epoch;
  int                 cases;
  int                 kept;
  int                 dropped;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  // REFERENCE RULE
  // An address fence covers a fault only when a first-stage PTE decides it
  // and its address falls in the region that the stopping PTE maps. A fence
  // without address covers it by V, ASID and VMID, where a fence naming an
  // ASID misses a global fault, and HFENCE.GVMA covers it by VMID alone.
  // HFENCE.VVMA orders the VS stage only, so it never covers a fault of a
  // Bare VS stage.
  function automatic bit fault_covered(fence_t fence, entry_tag_t tag, level_e level, bit s1_leaf,
                                       bit is_global);
    bit address_hit;
    bit asid_hit;
    bit vmid_hit;
    address_hit = !fence.has_addr
        || (s1_leaf && ((fence.addr[PAGE_OFFSET_W+:VPN_W] >> (LEVEL_VPN_W * int'(level)))
                        == (tag.vpn >> (LEVEL_VPN_W * int'(level)))));
    asid_hit    = !fence.has_asid || (!is_global && (fence.asid == tag.asid));
    vmid_hit    = !fence.has_vmid || (fence.vmid == tag.vmid);
    case (fence.kind)
      FENCE_SFENCE_VMA:  return !tag.v && asid_hit && address_hit;
      FENCE_HFENCE_VVMA: return tag.v && !tag.vs_bare && vmid_hit && asid_hit && address_hit;
      default:           return tag.v && vmid_hit;
    endcase
  endfunction

  // A translation of a Bare VS stage goes with HFENCE.GVMA of its VMID alone.
  function automatic bit bare_covered(fence_t fence, entry_tag_t tag);
    case (fence.kind)
      FENCE_HFENCE_GVMA: return !fence.has_vmid || (fence.vmid == tag.vmid);
      default:           return 1'b0;
    endcase
  endfunction

  // STIMULUS
  localparam int FENCE_INSIDE  = 0;  // address fence of another page of the region
  localparam int FENCE_OUTSIDE = 1;  // address fence of a page just outside it
  localparam int FENCE_ASID    = 2;  // fence of the fault's ASID without address

  localparam int HELD     = 0;  // broadcast acknowledged before the fill
  localparam int AT_INPUT = 1;  // broadcast in the fill's input cycle
  localparam int AT_CHECK = 2;  // broadcast in the fill's check cycle

  localparam int OWNER_S1     = 0;  // decided by a first-stage PTE
  localparam int OWNER_G      = 1;  // decided by no first-stage PTE
  localparam int OWNER_GLOBAL = 2;  // decided by a global first-stage leaf

  // Whether a case is meant to keep its fill, written out apart from the rule
  function automatic bit intended_keep(int owner, int variant);
    case (owner)
      OWNER_S1: return variant == FENCE_OUTSIDE;
      OWNER_G:  return variant != FENCE_ASID;
      default:  return 1'b1;
    endcase
  endfunction

  function automatic entry_tag_t fault_tag(bit v);
    entry_tag_t tag;
    tag          = '0;
    tag.vpn      = VPN_W'({$urandom(), $urandom()});
    tag.vpn[1:0] = 2'(HOME_BANK);
    tag.v        = v;
    tag.asid     = v ? ASID_W'(7) : ASID_W'(5);
    tag.vmid     = v ? VMID_W'(3) : '0;
    return tag;
  endfunction

  function automatic fence_t fault_fence(entry_tag_t tag, level_e level, int variant);
    fence_t           fence;
    logic [VPN_W-1:0] vpn;
    vpn = tag.vpn;
    if (variant == FENCE_INSIDE && level != LEVEL_4K) begin
      vpn[$urandom_range(LEVEL_VPN_W * int'(level) - 1)] ^= 1'b1;
    end
    if (variant == FENCE_OUTSIDE) begin
      vpn[LEVEL_VPN_W * int'(level) + $urandom_range(LEVEL_VPN_W - 1)] ^= 1'b1;
    end
    fence          = '0;
    fence.kind     = tag.v ? FENCE_HFENCE_VVMA : FENCE_SFENCE_VMA;
    fence.has_addr = variant != FENCE_ASID;
    fence.addr     = XLEN'({vpn, PAGE_OFFSET_W'($urandom())});
    fence.has_asid = 1'b1;
    fence.asid     = tag.asid;
    fence.has_vmid = tag.v;
    fence.vmid     = tag.vmid;
    return fence;
  endfunction

  function automatic walk_ans_t fault_fill(entry_tag_t tag, level_e level, int owner,
                                           logic [EPOCH_W-1:0] fill_epoch, int age);
    walk_ans_t ans;
    ans                      = '0;
    ans.entry                = TRACKER_W'($urandom());
    ans.epoch                = fill_epoch;
    ans.age                  = ANSWER_AGE_W'(age);
    ans.tag                  = tag;
    ans.waiters.valid        = MAX_PORTS'($urandom()) | MAX_PORTS'(1);
    ans.waiters.mshr         = $urandom();
    ans.result.fault         = (tag.v || owner == OWNER_G) ? FAULT_GUEST_PAGE : FAULT_PAGE;
    ans.result.fault_g_stage = tag.v || owner == OWNER_G;
    ans.result.fault_level   = level;
    ans.result.fault_s1_leaf = owner != OWNER_G;
    ans.result.xlate.is_global = owner == OWNER_GLOBAL;
    ans.result.gpa           = {$urandom(), $urandom()};
    ans.result.xlate.s1_perm = perm_t'($urandom());
    return ans;
  endfunction

  task automatic next_cycle();
    @(posedge i_clk);
    #1;
    cycle++;
  endtask

  // Waits until the bank offers the slot of the next cycle, with no cleanup running.
  task automatic wait_slot();
    int waited;
    waited = 0;
    while (!(slot_open && !u_dut.inv_active) && waited < WAIT_MAX) begin
      next_cycle();
      waited++;
    end
    check(waited < WAIT_MAX, "slot never offered");
  endtask

  task automatic wait_ack();
    int waited;
    waited = 0;
    while (!inv_ack && waited < WAIT_MAX) begin
      next_cycle();
      waited++;
    end
    check(inv_ack, "broadcast not acknowledged");
    next_cycle();
  endtask

  task automatic fault_case(bit v, level_e level, int owner, int variant, int timing);
    entry_tag_t tag;
    fence_t     fence;
    walk_ans_t  ans;
    bit         expect_keep;
    string      label;
    tag         = fault_tag(v);
    fence       = fault_fence(tag, level, variant);
    expect_keep = !fault_covered(fence, tag, level, owner != OWNER_G, owner == OWNER_GLOBAL);
    label       = $sformatf("V=%0d level %0d %s, %s fence %s", v, level,
                            (owner == OWNER_S1) ? "first-stage owner" :
                            (owner == OWNER_G) ? "no first-stage owner" : "global first-stage owner",
                            (variant == FENCE_INSIDE) ? "inside" : (variant == FENCE_OUTSIDE) ? "outside" : "ASID",
                            (timing == HELD) ? "held" : (timing == AT_INPUT) ? "at the input" : "at the check");
    check(expect_keep == intended_keep(owner, variant),
          $sformatf("%s: the rule disagrees with the case", label));
    ans = fault_fill(tag, level, owner, epoch, 0);
    fill_case(ans, fence, expect_keep, timing, label);
  endtask

  // One fill, one broadcast at the given time, and the answer and report of
  // the fill two cycles after it.
  task automatic fill_case(walk_ans_t ans, fence_t fence, bit expect_keep, int timing, string label);
    if (timing == HELD) begin
      ans.epoch = epoch;
      ans.age   = ANSWER_AGE_W'(1);
      inv_valid = 1'b1;
      inv.fence = fence;
      epoch     = epoch + 1'b1;
      inv.epoch = epoch;
      next_cycle();
      inv_valid = 1'b0;
      wait_ack();
      wait_slot();
      next_cycle();
      fill_valid = 1'b1;
      fill       = ans;
    end else begin
      ans.epoch = epoch;
      ans.age   = '0;
      wait_slot();
      next_cycle();
      fill_valid = 1'b1;
      fill       = ans;
      if (timing == AT_INPUT) begin
        inv_valid = 1'b1;
        inv.fence = fence;
        epoch     = epoch + 1'b1;
        inv.epoch = epoch;
      end
    end

    next_cycle();
    fill_valid = 1'b0;
    inv_valid  = 1'b0;
    if (timing == AT_CHECK) begin
      inv_valid = 1'b1;
      inv.fence = fence;
      epoch     = epoch + 1'b1;
      inv.epoch = epoch;
    end
    next_cycle();
    inv_valid = 1'b0;

    check(report_valid && (report.entry == ans.entry) && (report.dropped == !expect_keep),
          $sformatf("%s: report valid %0d dropped %0d, expected dropped %0d", label, report_valid,
                    report.dropped, !expect_keep));
    check(rsp_valid == expect_keep, $sformatf("%s: answer %0d, expected %0d", label, rsp_valid, expect_keep));
    if (rsp_valid && expect_keep) begin
      check(rsp.from_walk && (rsp.result == ans.result) && (rsp.waiters == ans.waiters) && (rsp.epoch == epoch),
            $sformatf("%s: answer %p", label, rsp));
    end
    kept    += int'(expect_keep);
    dropped += int'(!expect_keep);
    cases++;
    if (u_dut.inv_active || inv_ack) begin
      wait_ack();
    end
  endtask

  // BARE VS STAGE
  // A translation or a fault of a V=1 context with vsatp Bare, against
  // HFENCE.VVMA of its VMID with and without address, and HFENCE.GVMA of it.
  localparam int BARE_VVMA_ADDRESS = 0;
  localparam int BARE_VVMA_SPACE   = 1;
  localparam int BARE_GVMA         = 2;

  int bare_cases;
  int bare_kept;

  task automatic bare_case(bit fault, int variant, int timing);
    entry_tag_t tag;
    fence_t     fence;
    walk_ans_t  ans;
    bit         expect_keep;
    string      label;
    tag         = fault_tag(1'b1);
    tag.vs_bare = 1'b1;
    tag.asid    = '0;
    if (fault) begin
      ans = fault_fill(tag, LEVEL_4K, OWNER_G, epoch, 0);
    end else begin
      ans                          = '0;
      ans.entry                    = TRACKER_W'($urandom());
      ans.tag                      = tag;
      ans.waiters.valid            = MAX_PORTS'($urandom()) | MAX_PORTS'(1);
      ans.waiters.mshr             = $urandom();
      ans.result.xlate.level       = LEVEL_4K;
      ans.result.xlate.guest_level = level_e'($urandom_range(3));
      ans.result.xlate.ppn         = {$urandom(), $urandom()};
      ans.result.xlate.s1_perm     = perm_t'($urandom());
      ans.result.xlate.g_perm      = perm_t'($urandom());
      ans.result.s1_perm_valid     = 1'b1;
    end
    fence          = '0;
    fence.kind     = (variant == BARE_GVMA) ? FENCE_HFENCE_GVMA : FENCE_HFENCE_VVMA;
    fence.has_addr = (variant == BARE_VVMA_ADDRESS);
    fence.addr     = XLEN'({tag.vpn, PAGE_OFFSET_W'($urandom())});
    fence.has_vmid = 1'b1;
    fence.vmid     = tag.vmid;
    expect_keep    = fault ? !fault_covered(fence, tag, LEVEL_4K, 1'b0, 1'b0)
                           : !bare_covered(fence, tag);
    label          = $sformatf("Bare VS %s, %s %s", fault ? "fault" : "translation",
                               (variant == BARE_VVMA_ADDRESS) ? "HFENCE.VVMA of its page" :
                               (variant == BARE_VVMA_SPACE) ? "HFENCE.VVMA of its VMID" :
                               "HFENCE.GVMA of its VMID",
                               (timing == HELD) ? "held" : (timing == AT_INPUT) ? "at the input" : "at the check");
    check(expect_keep == (variant != BARE_GVMA), $sformatf("%s: the rule disagrees with the case", label));
    fill_case(ans, fence, expect_keep, timing, label);
    bare_kept += int'(expect_keep);
    bare_cases++;
  endtask

  // MAIN
  initial begin
    o_done       = 1'b0;
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    cases        = 0;
    kept         = 0;
    dropped      = 0;
    epoch        = '0;
    rst_n        = 1'b0;
    lookup_valid = 1'b0;
    lookup       = '0;
    fill_valid   = 1'b0;
    fill         = '0;
    inv_valid    = 1'b0;
    inv          = '0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    next_cycle();

    for (int timing = HELD; timing <= AT_CHECK; timing++) begin
      for (int v = 0; v < 2; v++) begin
        for (int level = 0; level < 4; level++) begin
          for (int owner = OWNER_S1; owner <= OWNER_GLOBAL; owner++) begin
            for (int variant = FENCE_INSIDE; variant <= FENCE_ASID; variant++) begin
              fault_case(1'(v), level_e'(level), owner, variant, timing);
            end
          end
        end
      end
    end

    check(cases == 216 && kept == 144, "fault cases not all run");
    $display("%s: %0d fault fills, %0d kept, %0d dropped", NAME, cases, kept, dropped);

    bare_cases = 0;
    bare_kept  = 0;
    for (int timing = HELD; timing <= AT_CHECK; timing++) begin
      for (int fault = 0; fault < 2; fault++) begin
        for (int variant = BARE_VVMA_ADDRESS; variant <= BARE_GVMA; variant++) begin
          bare_case(1'(fault), variant, timing);
        end
      end
    end
    check(bare_cases == 18 && bare_kept == 12, "Bare VS cases not all run");
    $display("%s: %0d Bare VS fills, %0d kept", NAME, bare_cases, bare_kept);
    o_passed = passed;
    o_failed = failed;
    o_done   = 1'b1;
  end

endmodule
