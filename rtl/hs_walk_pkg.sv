// Walk context state and step types private to the walker pool.
package hs_walk_pkg;
  import hs_pkg::*;

  // PAGE-TABLE GEOMETRY
  localparam int unsigned PTE_OFFSET_W = 3;
  localparam int unsigned G_ROOT_VPN_W = LEVEL_VPN_W + 2;  // 16 KiB x4 root tables
  localparam int unsigned SV39X4_GPA_W = 41;
  localparam int unsigned SV48X4_GPA_W = 50;
  localparam int unsigned SV39_VPN_W = 27;
  localparam int unsigned SV48_VPN_W = 36;
  localparam int unsigned INDEXED_W = 4 * LEVEL_VPN_W;  // page bits that a level index can select

  // CONTEXT STATUS
  typedef enum logic [2:0] {
    STATUS_IDLE  = 3'd0,
    STATUS_READY = 3'd1,  // waits for the step pipeline
    STATUS_PIPE  = 3'd2,  // in the step pipeline
    STATUS_ISSUE = 3'd3,  // read waits for the AR slot
    STATUS_WAIT  = 3'd4,  // read issued, no beat yet
    STATUS_CACHE = 3'd5   // walk cache RAM read in flight
  } status_e;

  typedef enum logic [1:0] {
    PHASE_START = 2'd0,
    PHASE_S1    = 2'd1,  // first-stage PTE read
    PHASE_G     = 2'd2   // G-stage PTE read
  } phase_e;

  // CONTEXT STATE
  typedef struct packed {
    logic [TRACKER_W-1:0] entry;
    logic [VPN_W-1:0]     vpn;
    ctx_t                 ctx;
    phase_e               phase;
    logic                 g_final;        // G stage translates the final address
    level_e               s1_level;
    level_e               g_level;
    logic [GPA_W-1:0]     s1_addr;        // first-stage PTE, guest physical when v
    logic [PPN_W-1:0]     gpn;            // final guest physical page
    logic                 s1_leaf;
    level_e               s1_leaf_level;
    logic                 is_global;
    perm_t                s1_perm;
    logic [PA_W-1:0]      rd_addr;
  } walk_state_t;

  typedef struct packed {
    logic [XLEN-1:0] data;
    logic            error;
  } pte_beat_t;

  typedef struct packed {
    walk_state_t      state;
    logic             read;
    logic             finish;
    walk_result_t     result;
    logic             settles;         // a read PTE ends the walk or is its leaf
    logic             stops;           // a first-stage leaf or invalid PTE, or any fault
    logic             s1_global_leaf;  // and it was a valid global leaf
    logic             g_entry;         // a G-stage PTE passed every check
    logic             g_leaf;
    level_e           g_level;
    logic [VPN_W-1:0] g_gpn;           // guest physical page it translates
    logic [XLEN-1:0]  pte;
  } step_out_t;

  // WALK CACHES
  localparam int unsigned SLOT_W = 3;  // PTE within a 64-byte line
  localparam int unsigned LINE_OFFSET_W = SLOT_W + PTE_OFFSET_W;
  localparam int unsigned LINE_ADDR_W = GPA_W - LINE_OFFSET_W;

  typedef struct packed {
    logic                   v;
    logic [VMID_W-1:0]      vmid;
    logic [ASID_W-1:0]      asid;
    level_e                 level;
    logic [LINE_ADDR_W-1:0] line;   // guest physical when v
  } pwc_key_t;

  typedef struct packed {
    logic [VMID_W-1:0] vmid;
    logic [VPN_W-1:0]  gpn;
  } gtlb_key_t;

  // HELPERS
  function automatic level_e mode_top_level(mode_e mode);
    return (mode == MODE_SV48) ? LEVEL_512G : LEVEL_1G;
  endfunction

  // Page-number bits below a page of the given size.
  function automatic logic [PPN_W-1:0] level_low_mask(level_e level);
    logic [PPN_W-1:0] mask;
    case (level)
      LEVEL_2M:   mask = PPN_W'((1 << LEVEL_VPN_W) - 1);
      LEVEL_1G:   mask = PPN_W'((1 << (2 * LEVEL_VPN_W)) - 1);
      LEVEL_512G: mask = PPN_W'((1 << (3 * LEVEL_VPN_W)) - 1);
      default:    mask = '0;
    endcase
    return mask;
  endfunction

  function automatic logic [LEVEL_VPN_W-1:0] page_index(logic [INDEXED_W-1:0] page, level_e level);
    logic [LEVEL_VPN_W-1:0] index;
    unique case (level)
      LEVEL_4K:   index = page[0+:LEVEL_VPN_W];
      LEVEL_2M:   index = page[LEVEL_VPN_W+:LEVEL_VPN_W];
      LEVEL_1G:   index = page[2*LEVEL_VPN_W+:LEVEL_VPN_W];
      LEVEL_512G: index = page[3*LEVEL_VPN_W+:LEVEL_VPN_W];
    endcase
    return index;
  endfunction

  function automatic level_e level_min(level_e first, level_e second);
    return (first < second) ? first : second;
  endfunction

endpackage
