// Transaction-level translation model of the lookup ports.
package tb_model_pkg;
  import hs_pkg::*;
  import tb_mem_pkg::*;

  typedef enum int {
    REASON_NONE,
    REASON_NONCANONICAL,
    REASON_PASSTHROUGH_RANGE,
    REASON_GPA_RANGE,
    REASON_INVALID,
    REASON_RESERVED,
    REASON_NONLEAF_BITS,
    REASON_LAST_NONLEAF,
    REASON_MISALIGNED,
    REASON_ACCESSED,
    REASON_NO_USER,
    REASON_PERMISSION,
    REASON_BUS_ERROR
  } reason_e;

  typedef enum int {
    STAGE_NONE,
    STAGE_FIRST,
    STAGE_G_IMPLICIT,
    STAGE_G_FINAL
  } stage_e;

  typedef struct {
    lookup_rsp_t rsp;       // tag left zero
    reason_e     reason;
    stage_e      stage;
    bit          no_walk;   // answered by the L1 alone
    int          s1_level;  // -1 for a Bare or unreached stage
    int          g_level;
    int          implicit_level;  // G-stage leaf of a faulting implicit read, else -1
  } model_rsp_t;

  typedef enum int {
    G_OK,
    G_GUEST_FAULT,
    G_ACCESS_FAULT
  } g_status_e;

  // Values chosen for words that had several legal values
  class tb_choice;
    bit [52:0] words[$];
    bit [63:0] values[$];
  endclass

  class tb_ref_model;
    tb_memory  mem;
    bit [63:0] override_words[bit [52:0]];
    bit        trace;
    bit [52:0] read_log[$];

    function new(tb_memory mem);
      this.mem = mem;
    endfunction

    function bit [63:0] read_pte(bit [55:0] addr, output bit error);
      bit [63:0] value;
      error = mem.resp(addr) != RESP_OKAY;
      if (override_words.exists(addr[55:3])) value = override_words[addr[55:3]];
      else value = mem.read(addr);
      if (trace) $display("  model read %h = %h%s", addr, value, error ? " error" : "");
      read_log.push_back(addr[55:3]);
      return value;
    endfunction

    static function bit reserved_encoding(bit [63:0] pte);
      if (pte[0] == 1'b0) return 1;
      if (pte[1] == 1'b0 && pte[2] == 1'b1) return 1;
      if (pte[63:54] != 0) return 1;
      return 0;
    endfunction

    static function reason_e encoding_reason(bit [63:0] pte);
      if (pte[0] == 1'b0) return REASON_INVALID;
      return REASON_RESERVED;
    endfunction

    static function bit is_store(lookup_req_t request);
      return request.access == ACCESS_STORE || request.access == ACCESS_AMO;
    endfunction

    // G-stage walk of one guest physical address
    function g_status_e g_walk(ctx_t ctx, bit [55:0] gpa, output bit [55:0] pa,
                               output bit [63:0] leaf, output int level, output reason_e reason);
      int top;
      int width;
      bit [55:0] table_addr;
      top = (ctx.g_mode == MODE_SV48) ? 3 : 2;
      width = (ctx.g_mode == MODE_SV48) ? 50 : 41;
      pa = 0;
      leaf = 0;
      level = -1;
      reason = REASON_NONE;
      if ((gpa >> width) != 0) begin
        reason = REASON_GPA_RANGE;
        return G_GUEST_FAULT;
      end
      table_addr = 56'({ctx.g_root[PPN_W-1:2], 2'b00}) << 12;
      for (int i = top; i >= 0; i--) begin
        bit [10:0] index;
        bit [63:0] pte;
        bit error;
        index = 11'(gpa >> (PAGE_OFFSET_W + LEVEL_VPN_W * i));
        if (i != top) index[10:9] = 2'b00;
        pte = read_pte(table_addr + 56'(index) * 8, error);
        if (error) begin
          reason = REASON_BUS_ERROR;
          return G_ACCESS_FAULT;
        end
        if (reserved_encoding(pte)) begin
          reason = encoding_reason(pte);
          return G_GUEST_FAULT;
        end
        if (pte[1] || pte[3]) begin
          bit [43:0] ppn;
          bit [43:0] low_mask;
          ppn = pte[53:10];
          low_mask = (44'd1 << (LEVEL_VPN_W * i)) - 1;
          level = i;
          leaf = pte;
          if ((ppn & low_mask) != 0) begin
            reason = REASON_MISALIGNED;
            return G_GUEST_FAULT;
          end
          if (!pte[4]) begin
            reason = REASON_NO_USER;
            return G_GUEST_FAULT;
          end
          if (!pte[6]) begin
            reason = REASON_ACCESSED;
            return G_GUEST_FAULT;
          end
          pa = ((56'(ppn) << 12) & ~((56'd1 << (PAGE_OFFSET_W + LEVEL_VPN_W * i)) - 1)) |
               (gpa & ((56'd1 << (PAGE_OFFSET_W + LEVEL_VPN_W * i)) - 1));
          return G_OK;
        end
        if (pte[4] || pte[6] || pte[7]) begin
          reason = REASON_NONLEAF_BITS;
          return G_GUEST_FAULT;
        end
        if (i == 0) begin
          reason = REASON_LAST_NONLEAF;
          return G_GUEST_FAULT;
        end
        table_addr = 56'(pte[53:10]) << 12;
      end
      return G_GUEST_FAULT;
    endfunction

    static function bit s1_denied(lookup_req_t request, bit [63:0] pte);
      bit read;
      bit write;
      bit execute;
      bit user;
      read = pte[1];
      write = pte[2] && pte[7];
      execute = pte[3];
      user = pte[4];
      if (!request.priv_s && !user) return 1;
      if (request.priv_s && user && (request.access == ACCESS_FETCH || !request.sum)) return 1;
      if (request.access == ACCESS_FETCH) return !execute;
      if (is_store(request)) return !write;
      if (request.hlvx) return !execute;
      return !(read || (execute && (request.mxr || (request.ctx.v && request.vs_mxr))));
    endfunction

    static function bit g_denied(lookup_req_t request, bit [63:0] pte);
      bit read;
      bit write;
      bit execute;
      read = pte[1];
      write = pte[2] && pte[7];
      execute = pte[3];
      if (request.access == ACCESS_FETCH) return !execute;
      if (is_store(request)) return !write;
      if (request.hlvx) return !execute;
      return !(read || (execute && request.mxr));
    endfunction

    function model_rsp_t fault(fault_e kind, reason_e reason, stage_e stage, bit [55:0] gpa,
                               bit implicit, model_rsp_t partial);
      model_rsp_t result;
      result = partial;
      result.rsp = '0;
      result.rsp.fault = kind;
      result.reason = reason;
      result.stage = stage;
      if (kind == FAULT_GUEST_PAGE) begin
        result.rsp.gpa = gpa;
        result.rsp.implicit = implicit;
      end
      return result;
    endfunction

    // Final G-stage translation of the access
    function model_rsp_t final_g(lookup_req_t request, bit [55:0] gpa, model_rsp_t partial);
      bit [55:0] pa;
      bit [63:0] leaf;
      int level;
      reason_e reason;
      g_status_e status;
      status = g_walk(request.ctx, gpa, pa, leaf, level, reason);
      partial.g_level = level;
      if (status == G_ACCESS_FAULT)
        return fault(FAULT_ACCESS, reason, STAGE_G_FINAL, 0, 0, partial);
      if (status == G_GUEST_FAULT)
        return fault(FAULT_GUEST_PAGE, reason, STAGE_G_FINAL, gpa, 0, partial);
      if (g_denied(request, leaf))
        return fault(FAULT_GUEST_PAGE, REASON_PERMISSION, STAGE_G_FINAL, gpa, 0, partial);
      partial.rsp = '0;
      partial.rsp.ppn = pa[55:12];
      return partial;
    endfunction

    function model_rsp_t translate(lookup_req_t request);
      model_rsp_t result;
      ctx_t ctx;
      bit [63:0] vaddr;
      bit g_paged;
      int top;
      bit [55:0] table_addr;
      ctx = request.ctx;
      vaddr = request.vaddr;
      g_paged = ctx.v && ctx.g_mode != MODE_BARE;
      result.rsp = '0;
      result.reason = REASON_NONE;
      result.stage = STAGE_NONE;
      result.no_walk = 0;
      result.s1_level = -1;
      result.g_level = -1;
      result.implicit_level = -1;

      // Pass-through
      if (ctx.s1_mode == MODE_BARE && !g_paged) begin
        result.no_walk = 1;
        if (vaddr[63:56] != 0) return fault(FAULT_ACCESS, REASON_PASSTHROUGH_RANGE, STAGE_FIRST, 0, 0, result);
        result.rsp.ppn = vaddr[55:12];
        return result;
      end

      // Bare VS stage over a paged G stage
      if (ctx.s1_mode == MODE_BARE) begin
        int width;
        width = (ctx.g_mode == MODE_SV48) ? 50 : 41;
        if ((vaddr >> width) != 0) begin
          result.no_walk = 1;
          return fault(FAULT_GUEST_PAGE, REASON_GPA_RANGE, STAGE_G_FINAL, vaddr[55:0], 0, result);
        end
        return final_g(request, vaddr[55:0], result);
      end

      // Canonical address
      top = (ctx.s1_mode == MODE_SV48) ? 3 : 2;
      begin
        int msb;
        bit [63:0] upper;
        msb = (ctx.s1_mode == MODE_SV48) ? 47 : 38;
        upper = $signed(vaddr << (63 - msb)) >>> (63 - msb);
        if (upper != vaddr) begin
          result.no_walk = 1;
          return fault(FAULT_PAGE, REASON_NONCANONICAL, STAGE_FIRST, 0, 0, result);
        end
      end

      // First-stage walk
      table_addr = 56'(ctx.s1_root) << 12;
      for (int i = top; i >= 0; i--) begin
        bit [55:0] entry_gpa;
        bit [55:0] entry_pa;
        bit [63:0] pte;
        bit error;
        entry_gpa = table_addr + 56'(vaddr[PAGE_OFFSET_W + LEVEL_VPN_W * i +: LEVEL_VPN_W]) * 8;
        entry_pa = entry_gpa;
        if (g_paged) begin
          bit [63:0] g_leaf;
          int g_level;
          reason_e reason;
          g_status_e status;
          status = g_walk(ctx, entry_gpa, entry_pa, g_leaf, g_level, reason);
          result.implicit_level = g_level;
          if (status == G_ACCESS_FAULT)
            return fault(FAULT_ACCESS, reason, STAGE_G_IMPLICIT, 0, 0, result);
          if (status == G_GUEST_FAULT)
            return fault(FAULT_GUEST_PAGE, reason, STAGE_G_IMPLICIT, entry_gpa, 1, result);
          // Implicit PTE reads are loads for the G stage, and MXR does not apply
          if (!g_leaf[1])
            return fault(FAULT_GUEST_PAGE, REASON_PERMISSION, STAGE_G_IMPLICIT, entry_gpa, 1, result);
        end
        pte = read_pte(entry_pa, error);
        if (error) return fault(FAULT_ACCESS, REASON_BUS_ERROR, STAGE_FIRST, 0, 0, result);
        if (reserved_encoding(pte))
          return fault(FAULT_PAGE, encoding_reason(pte), STAGE_FIRST, 0, 0, result);
        if (pte[1] || pte[3]) begin
          bit [43:0] ppn;
          bit [55:0] low_mask;
          bit [55:0] gpa;
          ppn = pte[53:10];
          result.s1_level = i;
          low_mask = (56'd1 << (PAGE_OFFSET_W + LEVEL_VPN_W * i)) - 1;
          if (s1_denied(request, pte))
            return fault(FAULT_PAGE, REASON_PERMISSION, STAGE_FIRST, 0, 0, result);
          if ((56'(ppn) << 12) & low_mask)
            return fault(FAULT_PAGE, REASON_MISALIGNED, STAGE_FIRST, 0, 0, result);
          if (!pte[6]) return fault(FAULT_PAGE, REASON_ACCESSED, STAGE_FIRST, 0, 0, result);
          gpa = ((56'(ppn) << 12) & ~low_mask) | (vaddr[55:0] & low_mask);
          if (!g_paged) begin
            result.rsp.ppn = gpa[55:12];
            return result;
          end
          return final_g(request, gpa, result);
        end
        if (pte[4] || pte[6] || pte[7])
          return fault(FAULT_PAGE, REASON_NONLEAF_BITS, STAGE_FIRST, 0, 0, result);
        if (i == 0) return fault(FAULT_PAGE, REASON_LAST_NONLEAF, STAGE_FIRST, 0, 0, result);
        table_addr = 56'(pte[53:10]) << 12;
      end
      return result;
    endfunction

    // Every answer legal for a lookup accepted at first and answered at last.
    // A page marked global in another address space of the same VMID may be
    // translated by that mapping too, because the privileged specification
    // lets either mapping be used when software marks a page global that is
    // mapped otherwise elsewhere. The lookup's own answers come first.
    function void legal_answers(lookup_req_t request, longint unsigned first,
                                longint unsigned last, ref model_rsp_t answers[$]);
      own_answers(request, first, last, answers);
      if (request.ctx.s1_mode == MODE_BARE) return;
      foreach (mem.globals[i]) begin
        global_rec_t other;
        bit [63:0] size;
        lookup_req_t alias_request;
        model_rsp_t alias_answers[$];
        other = mem.globals[i];
        size = 64'd1 << (PAGE_OFFSET_W + LEVEL_VPN_W * other.level);
        if (other.ctx.v != request.ctx.v || (request.ctx.v && other.ctx.vmid != request.ctx.vmid)) continue;
        if (other.ctx.asid == request.ctx.asid && other.ctx.s1_root == request.ctx.s1_root) continue;
        if ((request.vaddr & ~(size - 1)) != (other.base & ~(size - 1))) continue;
        alias_request = request;
        alias_request.ctx = other.ctx;
        own_answers(alias_request, first, last, alias_answers);
        foreach (alias_answers[k]) begin
          bit duplicate;
          duplicate = 0;
          foreach (answers[j]) if (answers[j].rsp == alias_answers[k].rsp) duplicate = 1;
          if (!duplicate) answers.push_back(alias_answers[k]);
        end
      end
    endfunction

    // Words with more than one legal value are branched on only where a walk
    // reads them.
    function void own_answers(lookup_req_t request, longint unsigned first,
                              longint unsigned last, ref model_rsp_t answers[$]);
      bit [52:0] ambiguous_list[$];
      bit ambiguous[bit [52:0]];
      tb_choice work[$];
      int runs;
      answers.delete();
      mem.ambiguous_words(first, last, ambiguous_list);
      foreach (ambiguous_list[i]) ambiguous[ambiguous_list[i]] = 1;
      begin
        tb_choice start;
        start = new();
        work.push_back(start);
      end
      runs = 0;
      while (work.size() != 0 && runs < 64) begin
        tb_choice choice;
        model_rsp_t answer;
        int branch;
        choice = work.pop_front();
        override_words.delete();
        foreach (choice.words[i]) override_words[choice.words[i]] = choice.values[i];
        read_log.delete();
        answer = translate(request);
        runs++;
        branch = -1;
        foreach (read_log[i])
          if (branch < 0 && ambiguous.exists(read_log[i]) && !override_words.exists(read_log[i]))
            branch = i;
        if (branch < 0) begin
          bit duplicate;
          duplicate = 0;
          foreach (answers[k]) if (answers[k].rsp == answer.rsp) duplicate = 1;
          if (!duplicate) answers.push_back(answer);
        end else begin
          bit [63:0] values[$];
          mem.versions(read_log[branch], first, last, values);
          foreach (values[v]) begin
            tb_choice next;
            next = new();
            next.words = choice.words;
            next.values = choice.values;
            next.words.push_back(read_log[branch]);
            next.values.push_back(values[v]);
            work.push_back(next);
          end
        end
      end
      override_words.delete();
      if (answers.size() == 0) answers.push_back(translate(request));
    endfunction
  endclass

endpackage
