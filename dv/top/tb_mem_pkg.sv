// Page-table memory with a write history, and a page-table builder.
package tb_mem_pkg;
  import hs_pkg::*;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // PTE BITS
  localparam bit [63:0] PTE_V = 64'h001;
  localparam bit [63:0] PTE_R = 64'h002;
  localparam bit [63:0] PTE_W = 64'h004;
  localparam bit [63:0] PTE_X = 64'h008;
  localparam bit [63:0] PTE_U = 64'h010;
  localparam bit [63:0] PTE_G = 64'h020;
  localparam bit [63:0] PTE_A = 64'h040;
  localparam bit [63:0] PTE_D = 64'h080;
  localparam bit [63:0] PTE_LEAF_ALL = PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef enum int {
    SPACE_S1,  // V=0 first stage
    SPACE_VS,  // V=1 first stage
    SPACE_G    // G stage
  } space_e;

  // Translations a page-table word takes part in, so that a fence can be
  // matched against a write
  typedef struct {
    space_e     space;
    bit         leaf;
    bit [63:0]  base;  // virtual or guest physical base of the leaf
    int         level;
    bit [15:0]  asid;
    bit         global_page;
    bit [13:0]  vmid;
  } scope_t;

  typedef struct {
    bit [52:0]       word;
    bit [63:0]       old_value;
    bit [63:0]       new_value;
    longint unsigned write_cycle;
    longint unsigned retire_cycle;
    scope_t          scope;
  } write_rec_t;

  function automatic bit [63:0] level_bytes(int level);
    return 64'd1 << (PAGE_OFFSET_W + LEVEL_VPN_W * level);
  endfunction

  function automatic bit fence_covers(fence_t fence, scope_t scope);
    bit in_range;
    bit [63:0] size;
    size = level_bytes(scope.level);
    in_range = (fence.addr & ~(size - 1)) == (scope.base & ~(size - 1));
    case (fence.kind)
      FENCE_SFENCE_VMA: begin
        if (scope.space != SPACE_S1) return 0;
      end
      FENCE_HFENCE_VVMA: begin
        if (scope.space != SPACE_VS) return 0;
        if (fence.has_vmid && fence.vmid != scope.vmid) return 0;
      end
      default: begin
        if (scope.space != SPACE_G) return 0;
        if (fence.has_vmid && fence.vmid != scope.vmid) return 0;
        if (fence.has_addr && !(scope.leaf && in_range)) return 0;
        return 1;
      end
    endcase
    if (fence.has_addr && !(scope.leaf && in_range)) return 0;
    if (fence.has_asid && (scope.global_page || fence.asid != scope.asid)) return 0;
    return 1;
  endfunction

  // A page-table page: the stage and address space it serves, the level of its
  // PTEs and the first address they map
  typedef struct {
    space_e    space;
    int        level;
    bit [63:0] base;
    int        address_bits;  // first-stage addresses sign-extend from here
    bit [15:0] asid;
    bit        global_page;   // a global pointer leads here
    bit [13:0] vmid;
  } table_rec_t;

  function automatic bit pte_is_pointer(bit [63:0] pte);
    return pte[0] && !pte[1] && !pte[3];
  endfunction

  // A first-stage leaf with G set, by the context that maps it
  typedef struct {
    ctx_t      ctx;
    bit [63:0] base;
    int        level;
  } global_rec_t;

  // MEMORY
  class tb_memory;
    bit [63:0]       words[bit [52:0]];
    global_rec_t     globals[$];
    bit [1:0]        line_resp[bit [49:0]];
    write_rec_t      history[$];
    table_rec_t      tables[bit [43:0]];  // by host frame
    longint unsigned now;

    // Generated leaf table: word j holds a leaf for frame base + perm(j)
    bit              gen_enable;
    bit [55:0]       gen_base;
    int unsigned     gen_words;
    bit [43:0]       gen_ppn_base;
    bit [63:0]       gen_flags;
    int unsigned     gen_multiplier;
    int unsigned     gen_offset;

    function bit [63:0] read(bit [55:0] addr);
      bit [52:0] index;
      index = addr[55:3];
      if (words.exists(index)) return words[index];
      if (gen_enable && addr >= gen_base && addr < gen_base + 56'(gen_words) * 8) begin
        int unsigned j;
        j = 32'((addr - gen_base) >> 3);
        return ((64'(gen_ppn_base) + 64'(gen_permute(j))) << 10) | gen_flags;
      end
      return 64'd0;
    endfunction

    function int unsigned gen_permute(int unsigned j);
      return (j * gen_multiplier + gen_offset) % gen_words;
    endfunction

    function bit [1:0] resp(bit [55:0] addr);
      if (line_resp.exists(addr[55:6])) return line_resp[addr[55:6]];
      return RESP_OKAY;
    endfunction

    // Initial contents, before any lookup can see them
    function void poke(bit [55:0] addr, bit [63:0] value);
      words[addr[55:3]] = value;
    endfunction

    // A page-table page that a builder made. A G-stage root spans four frames.
    function void add_table(bit [55:0] host_addr, int pages, table_rec_t record);
      for (int page = 0; page < pages; page++) begin
        table_rec_t part;
        part = record;
        part.base = record.base + (64'(page) << (PAGE_OFFSET_W + LEVEL_VPN_W * (record.level + 1)));
        tables[44'(host_addr >> 12) + 44'(page)] = part;
      end
    endfunction

    // Stage, address space and region of the PTE at a host address, taken
    // from the tables the builders made. A level-L PTE maps 2^(12+9L) bytes.
    function bit table_scope(bit [55:0] addr, output scope_t scope);
      table_rec_t page_table;
      bit [63:0] base;
      if (!tables.exists(addr[55:12])) return 0;
      page_table = tables[addr[55:12]];
      base = page_table.base + (64'(addr[11:3]) << (PAGE_OFFSET_W + LEVEL_VPN_W * page_table.level));
      if (page_table.space != SPACE_G)
        base = 64'($signed(base << (64 - page_table.address_bits)) >>> (64 - page_table.address_bits));
      scope.space = page_table.space;
      scope.leaf = 1;
      scope.base = base;
      scope.level = page_table.level;
      scope.asid = page_table.asid;
      scope.global_page = page_table.global_page;
      scope.vmid = page_table.vmid;
      return 1;
    endfunction

    // A write while traffic runs: the old value stays legal until a fence that
    // covers it completes. Where the word lies in a table that a builder made,
    // its scope comes from that table and the caller's is not used. An address
    // fence covers a leaf or invalid PTE of any level when its address falls in
    // the region that PTE maps, so a fault from that PTE goes stale with it.
    // A pointer that is replaced, or written over an invalid PTE, needs a fence
    // without an address, because the privileged specification lets an
    // implementation cache a PTE whose V bit is clear.
    function void write(bit [55:0] addr, bit [63:0] value, scope_t scope);
      write_rec_t record;
      scope_t own;
      record.word = addr[55:3];
      record.old_value = read(addr);
      record.new_value = value;
      record.write_cycle = now;
      record.retire_cycle = NEVER;
      record.scope = scope;
      if (table_scope(addr, own)) begin
        own.global_page = own.global_page || record.old_value[5] || value[5];
        record.scope = own;
      end
      if (pte_is_pointer(record.old_value) || (!record.old_value[0] && pte_is_pointer(value)))
        record.scope.leaf = 0;
      history.push_back(record);
      words[addr[55:3]] = value;
    endfunction

    function int retire(fence_t fence, longint unsigned issue_cycle, longint unsigned done_cycle);
      int count;
      count = 0;
      foreach (history[i]) begin
        if (history[i].retire_cycle == NEVER && history[i].write_cycle <= issue_cycle &&
            fence_covers(fence, history[i].scope)) begin
          history[i].retire_cycle = done_cycle;
          count++;
        end
      end
      return count;
    endfunction

    // Values of one word that a lookup accepted at first and answered at last may see
    function void versions(bit [52:0] word, longint unsigned first, longint unsigned last,
                           ref bit [63:0] values[$]);
      int records[$];
      values.delete();
      foreach (history[i]) if (history[i].word == word) records.push_back(i);
      if (records.size() == 0) begin
        values.push_back(read({word, 3'b000}));
        return;
      end
      for (int k = 0; k <= records.size(); k++) begin
        bit [63:0] value;
        longint unsigned start;
        longint unsigned stop;
        if (k == 0) begin
          value = history[records[0]].old_value;
          start = 0;
        end else begin
          value = history[records[k-1]].new_value;
          start = history[records[k-1]].write_cycle;
        end
        stop = (k < records.size()) ? history[records[k]].retire_cycle : NEVER;
        if (start <= last && stop >= first && !(value inside {values})) values.push_back(value);
      end
    endfunction

    function void ambiguous_words(longint unsigned first, longint unsigned last,
                                  ref bit [52:0] list[$]);
      bit seen[bit [52:0]];
      list.delete();
      foreach (history[i]) begin
        if (history[i].retire_cycle >= first && history[i].write_cycle <= last &&
            !seen.exists(history[i].word)) begin
          bit [63:0] values[$];
          seen[history[i].word] = 1;
          versions(history[i].word, first, last, values);
          if (values.size() > 1) list.push_back(history[i].word);
        end
      end
    endfunction
  endclass

  // PAGE-TABLE BUILDER
  // Tables of one stage in one address space. A table address plus
  // write_offset is where the table sits in host memory.
  class tb_pt_builder;
    tb_memory  mem;
    space_e    space;
    bit [55:0] next_frame;
    bit [55:0] frame_limit;
    bit [55:0] write_offset;

    function new(tb_memory mem, space_e space, bit [55:0] first_frame, bit [55:0] frame_limit,
                 bit [55:0] write_offset);
      this.mem = mem;
      this.space = space;
      this.next_frame = first_frame;
      this.frame_limit = frame_limit;
      this.write_offset = write_offset;
    endfunction

    function bit [55:0] alloc(int pages);
      bit [55:0] frame;
      bit [55:0] bytes;
      bytes = 56'(pages) << 12;
      frame = (next_frame + bytes - 1) & ~(bytes - 1);
      next_frame = frame + bytes;
      if (next_frame > frame_limit) $fatal(1, "page-table pool exhausted at %h", frame);
      return frame;
    endfunction

    function bit [55:0] new_root(mode_e mode);
      return alloc(space == SPACE_G ? 4 : 1);
    endfunction

    // Tells the memory whose root this is, so that writes below it get their
    // scope from the tables
    function void own_root(bit [55:0] root, mode_e mode, bit [15:0] asid, bit [13:0] vmid);
      table_rec_t record;
      record.space = space;
      record.level = top_level(mode);
      record.base = 0;
      record.address_bits = PAGE_OFFSET_W + LEVEL_VPN_W * (top_level(mode) + 1);
      record.asid = asid;
      record.global_page = 0;
      record.vmid = vmid;
      mem.add_table(root + write_offset, space == SPACE_G ? 4 : 1, record);
    endfunction

    function int top_level(mode_e mode);
      return (mode == MODE_SV48) ? 3 : 2;
    endfunction

    function bit [10:0] index(mode_e mode, bit [63:0] addr, int level);
      bit [10:0] value;
      value = 11'(addr >> (PAGE_OFFSET_W + LEVEL_VPN_W * level));
      if (!(space == SPACE_G && level == top_level(mode))) value[10:9] = 2'b00;
      return value;
    endfunction

    // Host address of the PTE at the given level, creating the tables above
    // it. Returns 0 when a leaf or a foreign entry is already in the way.
    function bit [55:0] slot(bit [55:0] root, mode_e mode, bit [63:0] addr, int level);
      bit [55:0] table_addr;
      table_addr = root;
      for (int i = top_level(mode); i > level; i--) begin
        bit [55:0] entry;
        bit [63:0] pte;
        entry = table_addr + 56'(index(mode, addr, i)) * 8 + write_offset;
        pte = mem.read(entry);
        if (pte[0] == 1'b0) begin
          bit [55:0] fresh;
          scope_t parent;
          fresh = alloc(1);
          mem.poke(entry, (64'(fresh >> 12) << 10) | PTE_V);
          if (mem.table_scope(entry, parent)) begin
            table_rec_t record;
            record = mem.tables[entry[55:12]];
            record.level = i - 1;
            record.base = parent.base;
            mem.add_table(fresh + write_offset, 1, record);
          end
          table_addr = fresh;
        end else if ((pte & (PTE_R | PTE_X)) != 0) begin
          return 56'd0;
        end else begin
          table_addr = 56'(pte[53:10]) << 12;
        end
      end
      return table_addr + 56'(index(mode, addr, level)) * 8 + write_offset;
    endfunction

    // Write a PTE value at a level; returns its host address or 0 on a clash
    function bit [55:0] map(bit [55:0] root, mode_e mode, bit [63:0] addr, int level,
                            bit [63:0] pte);
      bit [55:0] entry;
      entry = slot(root, mode, addr, level);
      if (entry == 0) return 0;
      if (mem.read(entry) != 0) return 0;
      mem.poke(entry, pte);
      return entry;
    endfunction
  endclass

  function automatic bit [63:0] make_pte(bit [43:0] ppn, bit [63:0] flags);
    return (64'(ppn) << 10) | flags;
  endfunction

endpackage
