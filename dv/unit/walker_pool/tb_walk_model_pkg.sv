// Page memory and reference walk model of the walker pool testbench.
package tb_walk_model_pkg;
  import hs_pkg::*;

  typedef bit [52:0] word_index_t;

  // PAGE MEMORY
  // Words change only together with a fence broadcast. Each change is logged
  // with the broadcast's sequence number, so the memory can be read as it was
  // after any broadcast.
  class page_memory;
    bit [63:0] words[word_index_t];
    bit        errors[word_index_t];

    typedef struct {
      int          seq;
      word_index_t index;
      bit [63:0]   old_value;
    } change_t;

    change_t log[$];

    function bit [63:0] read(bit [55:0] addr);
      word_index_t index = addr[55:3];
      return words.exists(index) ? words[index] : 64'd0;
    endfunction

    function bit [63:0] read_at(bit [55:0] addr, int seq);
      word_index_t index = addr[55:3];
      bit [63:0]   value = read(addr);
      for (int entry = log.size() - 1; entry >= 0; entry--) begin
        if (log[entry].seq > seq && log[entry].index == index) begin
          value = log[entry].old_value;
        end
      end
      return value;
    endfunction

    function void write(bit [55:0] addr, bit [63:0] value);
      words[addr[55:3]] = value;
    endfunction

    function void change(bit [55:0] addr, bit [63:0] value, int seq);
      change_t entry;
      entry.seq       = seq;
      entry.index     = addr[55:3];
      entry.old_value = read(addr);
      log.push_back(entry);
      words[addr[55:3]] = value;
    endfunction

    function void set_error(bit [55:0] addr);
      errors[addr[55:3]] = 1'b1;
    endfunction

    function void clear_error(bit [55:0] addr);
      errors.delete(addr[55:3]);
    endfunction

    function bit is_error(bit [55:0] addr);
      return errors.exists(addr[55:3]);
    endfunction
  endclass

  // REFERENCE WALK
  // Written from the privileged specification's Sv39/Sv48 algorithm and its
  // two-stage extension, with the block's rules: no A/D update, reserved bits
  // and non-leaf D/A/U fault, answers independent of the access type.
  typedef struct {
    bit        g_stage;
    bit        final_gpa;  // G stage translating the final address
    int        level;
    bit [55:0] pa;
    bit [55:0] gpa;        // address translated (G stage) or of the PTE (first stage)
    bit [63:0] pte;
  } load_t;

  typedef struct {
    fault_e    fault;      // FAULT_NONE, FAULT_GUEST_PAGE or FAULT_ACCESS
    bit [55:0] pa;
    int        level;      // -1 when the G stage is Bare
    int        stop_level; // level of the G-stage PTE where a fault stopped, the root before any read
    bit [3:0]  perm;
  } g_out_t;

  class walk_model;
    page_memory mem;
    int         seq;
    load_t      trace[$];

    function new(page_memory memory);
      mem = memory;
      seq = 0;
    endfunction

    local function bit [63:0] load(bit [55:0] pa, bit [55:0] gpa, bit g_stage, bit final_gpa,
                                   int level, output bit error);
      load_t record;
      record.g_stage   = g_stage;
      record.final_gpa = final_gpa;
      record.level     = level;
      record.pa        = pa;
      record.gpa       = gpa;
      record.pte       = mem.read_at(pa, seq);
      trace.push_back(record);
      error = mem.is_error(pa);
      return record.pte;
    endfunction

    static function bit [43:0] pte_ppn(bit [63:0] pte);
      return pte[53:10];
    endfunction

    static function bit [3:0] pte_perm(bit [63:0] pte);
      // {R, W and D, X, U}
      return {pte[1], pte[2] & pte[7], pte[3], pte[4]};
    endfunction

    static function bit pte_reserved(bit [63:0] pte);
      return (pte[0] == 1'b0) || (pte[1] == 1'b0 && pte[2] == 1'b1) || (pte[63:54] != 10'd0);
    endfunction

    // G-stage translation (Sv39x4 or Sv48x4) of a guest physical address.
    function g_out_t g_translate(ctx_t ctx, bit [55:0] gpa, bit final_gpa);
      g_out_t    out;
      int        levels;
      int        width;
      int        i;
      bit [55:0] a;
      bit [63:0] pte;
      bit        error;
      bit [10:0] index;
      out.fault = FAULT_NONE;
      out.perm  = 4'b1111;
      out.level = -1;
      out.pa    = gpa;
      if (ctx.g_mode == MODE_BARE) return out;
      levels = (ctx.g_mode == MODE_SV39) ? 3 : 4;
      width  = (levels == 3) ? 41 : 50;
      out.stop_level = levels - 1;
      if ((gpa >> width) != 0) begin
        out.fault = FAULT_GUEST_PAGE;
        return out;
      end
      // the root table is 16 KiB, so hgatp.PPN[1:0] reads as zero
      a = {ctx.g_root[43:2], 2'b00, 12'h000};
      i = levels - 1;
      forever begin
        index = (i == levels - 1) ? 11'((gpa >> (12 + 9 * i)) & 56'h7ff)
                                  : 11'((gpa >> (12 + 9 * i)) & 56'h1ff);
        pte = load(a + 56'(index) * 8, gpa, 1'b1, final_gpa, i, error);
        out.stop_level = i;
        if (error) begin
          out.fault = FAULT_ACCESS;
          return out;
        end
        if (pte_reserved(pte)) begin
          out.fault = FAULT_GUEST_PAGE;
          return out;
        end
        if (pte[1] || pte[3]) break;
        // a pointer must leave D, A and U clear
        if (pte[7] || pte[6] || pte[4]) begin
          out.fault = FAULT_GUEST_PAGE;
          return out;
        end
        i = i - 1;
        if (i < 0) begin
          out.fault = FAULT_GUEST_PAGE;
          return out;
        end
        a = {pte_ppn(pte), 12'h000};
      end
      // G-stage leaves are always checked as user pages
      if (!pte[4] || (i > 0 && (pte_ppn(pte) & ((44'd1 << (9 * i)) - 1)) != 0) || !pte[6]) begin
        out.fault = FAULT_GUEST_PAGE;
        return out;
      end
      // a VS-stage table read is an implicit load, so it needs R whatever MXR says
      if (!final_gpa && !pte[1]) begin
        out.fault = FAULT_GUEST_PAGE;
        return out;
      end
      out.level = i;
      out.perm  = pte_perm(pte);
      out.pa    = {(pte_ppn(pte) >> (9 * i)) << (9 * i), 12'h000}
                | (gpa & ((56'd1 << (12 + 9 * i)) - 1));
      return out;
    endfunction

    function walk_result_t walk(ctx_t ctx_in, bit [37:0] vpn, int snapshot);
      walk_result_t result;
      ctx_t         ctx;
      int           levels;
      int           i;
      bit [55:0]    a;
      bit [55:0]    pte_addr;
      bit [63:0]    pte;
      bit           error;
      bit           global_path;
      bit           global_above;  // pointers read above the current PTE
      bit [43:0]    gpn;
      g_out_t       g;
      int           level;

      // A fault names the level of the first-stage PTE where the walk
      // stopped, or of the G-stage one with a Bare first stage, and whether
      // the G stage failed. A first-stage PTE decides it when that PTE
      // failed or when its leaf chose the final address that the G stage
      // failed. It is global when a pointer above it, or that leaf, is.
      ctx    = ctx_normalize(ctx_in);
      seq    = snapshot;
      trace  = {};
      result = '0;

      // First stage Bare
      if (ctx.s1_mode == MODE_BARE) begin
        gpn = 44'(vpn);
        result.xlate.s1_perm = 4'b1111;
        if (!ctx.v) begin
          result.xlate.level       = LEVEL_4K;
          result.xlate.guest_level = LEVEL_4K;
          result.xlate.ppn         = gpn;
          result.xlate.g_perm      = 4'b1111;
          return result;
        end
        g = g_translate(ctx, {gpn, 12'h000}, 1'b1);
        if (g.fault != FAULT_NONE) begin
          result.fault         = g.fault;
          result.fault_g_stage = 1'b1;
          result.fault_level   = level_e'(g.stop_level);
          result.s1_perm_valid = 1'b1;
          result.gpa           = (g.fault == FAULT_GUEST_PAGE) ? {gpn, 12'h000} : 56'd0;
          return result;
        end
        level                    = (g.level < 0) ? 0 : g.level;
        result.gpa               = {gpn, 12'h000};
        result.xlate.level       = level_e'(level);
        result.xlate.guest_level = level_e'(level);
        result.xlate.ppn         = (g.pa[55:12] >> (9 * level)) << (9 * level);
        result.xlate.g_perm      = g.perm;
        return result;
      end

      // First stage Sv39 or Sv48, each PTE address through the G stage when v
      levels      = (ctx.s1_mode == MODE_SV39) ? 3 : 4;
      a           = {ctx.s1_root, 12'h000};
      i           = levels - 1;
      global_path = 1'b0;
      global_above = 1'b0;
      forever begin
        bit [55:0] pte_gpa;
        pte_addr = a + 56'((vpn >> (9 * i)) & 38'h1ff) * 8;
        pte_gpa  = pte_addr;
        if (ctx.v) begin
          g = g_translate(ctx, pte_addr, 1'b0);
          if (g.fault != FAULT_NONE) begin
            result.fault         = g.fault;
            result.fault_g_stage = 1'b1;
            result.fault_level   = level_e'(i);
            result.implicit      = (g.fault == FAULT_GUEST_PAGE);
            result.gpa      = (g.fault == FAULT_GUEST_PAGE) ? pte_addr : 56'd0;
            result.fault_s1_leaf = 1'b0;
            result.xlate.is_global = global_above;
            return result;
          end
          pte_addr = g.pa;
        end
        pte = load(pte_addr, pte_gpa, 1'b0, 1'b0, i, error);
        result.fault_level = level_e'(i);
        result.fault_s1_leaf = 1'b1;
        result.xlate.is_global = global_above;
        if (error) begin
          result.fault = FAULT_ACCESS;
          return result;
        end
        if (pte_reserved(pte)) begin
          result.fault = FAULT_PAGE;
          return result;
        end
        global_path = global_path | pte[5];
        if (pte[1] || pte[3]) break;
        if (pte[7] || pte[6] || pte[4]) begin
          result.fault = FAULT_PAGE;
          return result;
        end
        i = i - 1;
        if (i < 0) begin
          result.fault = FAULT_PAGE;
          return result;
        end
        a = {pte_ppn(pte), 12'h000};
        global_above = global_path;
      end
      if ((i > 0 && (pte_ppn(pte) & ((44'd1 << (9 * i)) - 1)) != 0) || !pte[6]) begin
        result.fault = FAULT_PAGE;
        return result;
      end
      result.fault_level = LEVEL_4K;
      result.fault_s1_leaf = 1'b0;
      gpn = ((pte_ppn(pte) >> (9 * i)) << (9 * i)) | (44'(vpn) & ((44'd1 << (9 * i)) - 1));
      result.xlate.s1_perm = pte_perm(pte);
      result.xlate.is_global = global_path;
      result.xlate.guest_level = level_e'(i);
      if (!ctx.v) begin
        result.xlate.level  = level_e'(i);
        result.xlate.ppn    = (gpn >> (9 * i)) << (9 * i);
        result.xlate.g_perm = 4'b1111;
        return result;
      end

      // Final guest physical address through the G stage
      g = g_translate(ctx, {gpn, 12'h000}, 1'b1);
      if (g.fault != FAULT_NONE) begin
        fault_e fault_kind = g.fault;
        bit [3:0] s1_perm = result.xlate.s1_perm;
        result               = '0;
        result.fault         = fault_kind;
        result.fault_g_stage = 1'b1;
        result.fault_level   = level_e'(i);
        result.fault_s1_leaf = 1'b1;
        result.s1_perm_valid = 1'b1;
        result.xlate.s1_perm = s1_perm;
        result.xlate.is_global = global_path;
        result.gpa           = (fault_kind == FAULT_GUEST_PAGE) ? {gpn, 12'h000} : 56'd0;
        return result;
      end
      level = (g.level < 0 || g.level > i) ? i : g.level;
      result.gpa          = {gpn, 12'h000};
      result.xlate.level  = level_e'(level);
      result.xlate.ppn    = (g.pa[55:12] >> (9 * level)) << (9 * level);
      result.xlate.g_perm = g.perm;
      return result;
    endfunction
  endclass

endpackage
