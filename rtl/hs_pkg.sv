// Parameters, field widths and transfer types shared by every Hengshan-TLB unit.
package hs_pkg;

  // SIZES AT FULL SCALE
  localparam int unsigned NUM_CORES = 8;
  localparam int unsigned NUM_PORTS = 2 * NUM_CORES;
  localparam int unsigned L1D_ENTRIES = 48;
  localparam int unsigned L1I_ENTRIES = 32;
  localparam int unsigned L1_MSHRS = 4;
  localparam int unsigned PORT_QUEUE_DEPTH = 4;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned L2_SETS = 128;
  localparam int unsigned L2_WAYS = 4;
  localparam int unsigned L2_SUPERPAGES = 32;
  localparam int unsigned BANK_MISS_DEPTH = 8;
  localparam int unsigned TRACKER_ENTRIES = 32;
  localparam int unsigned PENDING_DEPTH = 32;
  localparam int unsigned NUM_WALKERS = 16;

  // FIELD WIDTHS
  // Port, tracker and walker fields are sized for the full-scale counts, so the
  // reduced formal build keeps the same types and leaves the upper codes unused.
  localparam int unsigned XLEN = 64;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned VMID_W = 14;
  localparam int unsigned PA_W = 56;
  localparam int unsigned GPA_W = 56;
  localparam int unsigned PPN_W = 44;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned LEVEL_VPN_W = 9;
  localparam int unsigned VPN_W = 38;  // VA[49:12], wide enough for an Sv48x4 guest physical page
  localparam int unsigned MAX_PORTS = 16;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned MSHR_W = 2;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned TRACKER_W = 5;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned BANK_HISTORY = 4;  // broadcasts a bank keeps to judge older fills
  localparam int unsigned ANSWER_AGE_W = 3;
  localparam int unsigned L1_HISTORY = 2;  // broadcasts an L1 keeps to judge older answers
  localparam int unsigned ANSWER_AGE_LIMIT = 3;  // a walk answer this old is walked again
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned LINE_BEATS = 8;

  // ENCODINGS
  typedef enum logic [1:0] {
    MODE_BARE = 2'd0,
    MODE_SV39 = 2'd1,  // Sv39, or Sv39x4 in the G stage
    MODE_SV48 = 2'd2   // Sv48, or Sv48x4 in the G stage
  } mode_e;

  typedef enum logic [1:0] {
    ACCESS_LOAD  = 2'd0,
    ACCESS_STORE = 2'd1,
    ACCESS_AMO   = 2'd2,
    ACCESS_FETCH = 2'd3
  } access_e;

  typedef enum logic [1:0] {
    FAULT_NONE       = 2'd0,
    FAULT_PAGE       = 2'd1,
    FAULT_GUEST_PAGE = 2'd2,
    FAULT_ACCESS     = 2'd3
  } fault_e;

  typedef enum logic [1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } level_e;

  typedef enum logic [1:0] {
    FENCE_SFENCE_VMA  = 2'd0,
    FENCE_HFENCE_VVMA = 2'd1,
    FENCE_HFENCE_GVMA = 2'd2
  } fence_e;

  // TRANSLATION CONTEXT
  // Everything a walk depends on. Privilege, SUM, MXR and HLVX stay with the
  // lookup because a walk never depends on them.
  typedef struct packed {
    logic              v;
    mode_e             s1_mode;  // satp.MODE, or vsatp.MODE when v
    logic [ASID_W-1:0] asid;
    logic [PPN_W-1:0]  s1_root;
    mode_e             g_mode;   // hgatp.MODE
    logic [VMID_W-1:0] vmid;
    logic [PPN_W-1:0]  g_root;
  } ctx_t;

  // LOOKUP PORT
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [XLEN-1:0]  vaddr;
    access_e          access;
    logic             priv_s;    // effective privilege is S, else U
    logic             sum;       // sstatus.SUM, or vsstatus.SUM when v
    logic             mxr;       // sstatus.MXR, both stages
    logic             vs_mxr;    // vsstatus.MXR, VS stage only
    logic             hlvx;
    logic             prefetch;
    ctx_t             ctx;
  } lookup_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    fault_e           fault;
    logic             implicit;  // guest-page fault taken on a VS-stage PTE read
    logic [PPN_W-1:0] ppn;       // 4 KiB frame
    logic [GPA_W-1:0] gpa;       // faulting guest physical address
  } lookup_rsp_t;

  // TRANSLATIONS
  typedef struct packed {
    logic r;
    logic w;  // set only where that stage's D bit is set
    logic x;
    logic u;
  } perm_t;

  typedef struct packed {
    level_e           level;        // size of the combined entry
    level_e           guest_level;  // size of the first-stage leaf
    logic             is_global;
    logic [PPN_W-1:0] ppn;          // frame of the entry, bits below its size zero
    perm_t            s1_perm;
    perm_t            g_perm;
  } xlate_t;

  typedef struct packed {
    fault_e           fault;
    logic             fault_g_stage;  // the walk stopped on a G-stage PTE
    level_e           fault_level;    // where the walk stopped, see cover_level
    logic             fault_s1_leaf;  // a first-stage PTE decides the fault
    logic             implicit;
    logic             s1_perm_valid;  // first-stage leaf permissions valid beside a fault
    logic [GPA_W-1:0] gpa;            // 4 KiB guest page, or the faulting address
    xlate_t           xlate;
  } walk_result_t;

  typedef struct packed {
    logic [VPN_W-1:0]  vpn;
    logic              v;
    logic              vs_bare;
    logic [ASID_W-1:0] asid;
    logic [VMID_W-1:0] vmid;
  } entry_tag_t;

  // MISS PATH
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic              prefetch;
    logic              refetch;
    logic [VPN_W-1:0]  vpn;
    ctx_t              ctx;
  } miss_req_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    miss_req_t         miss;
  } bank_req_t;

  typedef struct packed {
    logic [MAX_PORTS-1:0]             valid;
    logic [MAX_PORTS-1:0][MSHR_W-1:0] mshr;
  } waiters_t;

  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    logic [VPN_W-1:0]     vpn;
    ctx_t                 ctx;
  } walk_req_t;

  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    logic [EPOCH_W-1:0]   epoch;
    walk_result_t         result;
  } walk_done_t;

  typedef struct packed {
    logic [TRACKER_W-1:0]    entry;
    logic [EPOCH_W-1:0]      epoch;
    logic [ANSWER_AGE_W-1:0] age;  // broadcasts seen since the walk finished, saturating
    entry_tag_t              tag;
    logic [NUM_BANKS-1:0]    bank;  // home bank, one-hot: the low bits of tag.vpn
    waiters_t                waiters;
    walk_result_t            result;
  } walk_ans_t;

  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    logic                 dropped;
  } fill_report_t;

  typedef struct packed {
    waiters_t           waiters;
    logic [EPOCH_W-1:0] epoch;
    logic               from_walk;
    walk_result_t       result;
  } bank_rsp_t;

  typedef struct packed {
    logic [MSHR_W-1:0]  mshr;
    logic [EPOCH_W-1:0] epoch;
    logic               from_walk;
    walk_result_t       result;
  } l1_fill_t;

  // INVALIDATION
  typedef struct packed {
    fence_e            kind;
    logic              has_addr;
    logic [XLEN-1:0]   addr;  // virtual address, guest physical for HFENCE.GVMA
    logic              has_asid;
    logic [ASID_W-1:0] asid;
    logic              has_vmid;
    logic [VMID_W-1:0] vmid;
  } fence_t;

  typedef struct packed {
    logic   resync;
    logic   toggle;
    fence_t fence;
  } xc_req_t;

  typedef struct packed {
    logic resync;
    logic toggle;
  } xc_ack_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    fence_t             fence;
  } inv_t;

  // MEMORY READS
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [PA_W-1:0]     addr;
    logic                line;  // eight-beat burst of one 64-byte line
  } rd_req_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
    logic                  last;
  } rd_beat_t;

  // HELPERS
  // Zero the fields a mode leaves unused, so that equal contexts compare equal.
  function automatic ctx_t ctx_normalize(ctx_t ctx);
    ctx_t result;
    result = ctx;
    if (ctx.s1_mode == MODE_BARE) begin
      result.asid    = '0;
      result.s1_root = '0;
    end
    if (!ctx.v) begin
      result.g_mode = MODE_BARE;
      result.vmid   = '0;
      result.g_root = '0;
    end else if (ctx.g_mode == MODE_BARE) begin
      result.g_root = '0;
    end
    return result;
  endfunction

  // The roots and the G-stage mode take no part in an entry's tag.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic entry_tag_t ctx_tag(ctx_t ctx, logic [VPN_W-1:0] vpn);
    entry_tag_t tag;
    tag.vpn     = vpn;
    tag.v       = ctx.v;
    tag.vs_bare = ctx.v && (ctx.s1_mode == MODE_BARE);
    tag.asid    = (ctx.s1_mode == MODE_BARE) ? '0 : ctx.asid;
    tag.vmid    = ctx.v ? ctx.vmid : '0;
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mask of the VPN bits an entry of the given size compares.
  function automatic logic [VPN_W-1:0] level_vpn_mask(level_e level);
    logic [VPN_W-1:0] mask;
    mask = '1;
    mask = mask << (LEVEL_VPN_W * level);
    return mask;
  endfunction

  // Size at which a fence address is compared. A V=1 translation is compared at
  // its guest leaf size, so every piece of a guest superpage goes with one
  // fence. A fault is compared at the region that its stopping PTE maps,
  // because software can turn that PTE into a leaf of that size.
  function automatic level_e cover_level(logic v, level_e level, level_e guest_level, logic fault,
                                         level_e fault_level);
    if (fault) begin
      return fault_level;
    end
    return v ? guest_level : level;
  endfunction

endpackage
