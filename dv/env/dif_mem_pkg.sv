// Test memory image

package dif_mem_pkg;

  timeunit 1ns;
  timeprecision 1ps;

  import dif_pkg::*;

  // Result of a walk through the test's page table
  typedef struct {
    tlb_status_e      status;
    bit [PPN_W-1:0]   ppn;
    bit [1:0]         level;
    bit               x;
    bit               u;
    bit               g;
    bit               mapped;
  } walk_t;

  // One leaf of the page table
  typedef struct {
    bit [63:0]        vbase;
    bit [PADDR_W-1:0] pbase;
    bit [1:0]         level;
    bit               x;
    bit               u;
    bit               g;
    tlb_status_e      status;
  } leaf_t;

  class dif_mem_image;

    bit [7:0] bytes[bit [PADDR_W-1:0]];

    // Leaves keyed by level and the virtual page number at that level
    leaf_t leaves[bit [63:0]];

    // Translation regime that read_parcel applies
    priv_e priv = PRIV_M;
    bit [3:0] satp_mode = SATP_BARE;

    // Unwritten memory reads as C.NOP
    function bit [7:0] filler_byte(bit [PADDR_W-1:0] pa);
      return pa[0] ? 8'h00 : 8'h01;
    endfunction

    function bit [7:0] read_byte_pa(bit [PADDR_W-1:0] pa);
      if (bytes.exists(pa)) return bytes[pa];
      return filler_byte(pa);
    endfunction

    function void write_byte_pa(bit [PADDR_W-1:0] pa, bit [7:0] b);
      bytes[pa] = b;
    endfunction

    function bit [15:0] read_parcel_pa(bit [PADDR_W-1:0] pa);
      return {read_byte_pa(pa + 1), read_byte_pa(pa)};
    endfunction

    function void write_parcel_pa(bit [PADDR_W-1:0] pa, bit [15:0] parcel);
      write_byte_pa(pa, parcel[7:0]);
      write_byte_pa(pa + 1, parcel[15:8]);
    endfunction

    function bit translating();
      return priv != PRIV_M && (satp_mode == SATP_SV39 || satp_mode == SATP_SV48);
    endfunction

    static function bit [63:0] leaf_key(bit [63:0] va, int level);
      bit [63:0] vpn;
      vpn = va >> (12 + 9 * level);
      return {level[1:0], vpn[61:0]};
    endfunction

    // Map one page of 4 KiB (level 0) up to 512 GiB (level 3)
    function void map_page(bit [63:0] va, bit [PADDR_W-1:0] pa, int level, bit x = 1'b1,
                           bit u = 1'b0, bit g = 1'b0, tlb_status_e status = TLB_OK);
      leaf_t leaf;
      bit [63:0] mask;
      mask = (64'd1 << (12 + 9 * level)) - 1;
      leaf.vbase = va & ~mask;
      leaf.pbase = pa & ~mask[PADDR_W-1:0];
      leaf.level = level[1:0];
      leaf.x = x;
      leaf.u = u;
      leaf.g = g;
      leaf.status = status;
      leaves[leaf_key(va, level)] = leaf;
    endfunction

    function void unmap_page(bit [63:0] va, int level);
      leaves.delete(leaf_key(va, level));
    endfunction

    // Find the leaf that covers a virtual address, smallest page first
    function bit find_leaf(bit [63:0] va, bit sv48, output leaf_t leaf);
      int top_level;
      top_level = sv48 ? 3 : 2;
      for (int level = 0; level <= top_level; level++) begin
        if (leaves.exists(leaf_key(va, level))) begin
          leaf = leaves[leaf_key(va, level)];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Answer of the page-table walker for one virtual page
    function walk_t walk(bit [VPN_W-1:0] vpn, bit sv48);
      walk_t result;
      leaf_t leaf;
      bit [63:0] va;
      va = {{(64 - VADDR_W) {vpn[VPN_W-1]}}, vpn, 12'h000};
      if (!sv48) va = {{25{va[38]}}, va[38:0]};
      result.status = TLB_PAGE_FAULT;
      result.mapped = 1'b0;
      if (find_leaf(va, sv48, leaf)) begin
        result.status = leaf.status;
        result.ppn = leaf.pbase[PADDR_W-1:12];
        result.level = leaf.level;
        result.x = leaf.x;
        result.u = leaf.u;
        result.g = leaf.g;
        result.mapped = 1'b1;
      end
      return result;
    endfunction

    // Physical address of a virtual one under the current regime
    function bit to_pa(bit [63:0] va, output bit [PADDR_W-1:0] pa);
      leaf_t leaf;
      bit [63:0] mask;
      if (!translating()) begin
        pa = va[PADDR_W-1:0];
        return 1'b1;
      end
      if (!find_leaf(va, satp_mode == SATP_SV48, leaf)) return 1'b0;
      mask = (64'd1 << (12 + 9 * leaf.level)) - 1;
      pa = leaf.pbase | va[PADDR_W-1:0] & mask[PADDR_W-1:0];
      return 1'b1;
    endfunction

    function bit [15:0] read_parcel(bit [63:0] vaddr);
      bit [PADDR_W-1:0] pa;
      if (!to_pa(vaddr, pa)) return 16'h0001;
      return read_parcel_pa(pa);
    endfunction

    function void write_parcel(bit [63:0] vaddr, bit [15:0] parcel);
      bit [PADDR_W-1:0] pa;
      if (to_pa(vaddr, pa)) write_parcel_pa(pa, parcel);
    endfunction

    // Parcels as they were before the last code patch, until the fetch side is redirected
    bit [15:0] held[bit [63:0]];

    function void hold_parcel(bit [63:0] vaddr);
      if (!held.exists(vaddr)) held[vaddr] = read_parcel(vaddr);
    endfunction

    function bit [15:0] read_parcel_held(bit [63:0] vaddr);
      if (held.exists(vaddr)) return held[vaddr];
      return read_parcel(vaddr);
    endfunction

    function void release_held();
      held.delete();
    endfunction

    function void clear();
      bytes.delete();
      leaves.delete();
      held.delete();
    endfunction

    // Load lines of "@address" followed by one hex byte per line
    function int load_hex(string path);
      int fd;
      string line;
      bit [PADDR_W-1:0] address;
      int count;
      int value;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      count = 0;
      address = '0;
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0) continue;
        if (line.getc(0) == "@") begin
          void'($sscanf(line.substr(1, line.len() - 1), "%h", address));
        end else if ($sscanf(line, "%h", value) == 1) begin
          write_byte_pa(address, value[7:0]);
          address++;
          count++;
        end
      end
      $fclose(fd);
      return count;
    endfunction

  endclass

endpackage
