// ITTAGE unit reference model

package ittage_tb_pkg;
  import dif_pkg::*;

  localparam int unsigned Rows = 512;
  localparam int unsigned Tagged = 6;

  // Tag width and fold index of tagged table I1 to I6
  localparam int unsigned TagWidth[1:Tagged] = '{9, 9, 10, 10, 11, 11};
  localparam int unsigned FoldIndex[1:Tagged] = '{2, 3, 4, 5, 6, 7};

  // Result of one lookup as the tables stood in its P1 cycle
  typedef struct {
    logic [8:0]  row[0:Tagged];
    logic [10:0] tag[1:Tagged];
    bit          hit[1:Tagged];
    bit          u[1:Tagged];
    bit          base_valid;
    int unsigned provider;
    itt_entry_t  provider_entry;
    int unsigned alt;
    itt_target_t alt_target;
    bit          alt_differs;
    int unsigned used;
    itt_target_t used_target;
    int unsigned swept_zero_tags;
  } lookup_t;

  class ittage_ref;
    // Table 0 is the base table. Fields a table does not hold stay zero.
    itt_entry_t table_q[0:Tagged][Rows];

    function logic [8:0] base_row(logic [VADDR_W-1:0] start);
      return start[9:1] ^ start[18:10];
    endfunction

    function logic [8:0] tagged_row(int unsigned k, logic [VADDR_W-1:0] start, hist_ckpt_t hist);
      return base_row(start) ^ hist.folds[FoldIndex[k]].index_small ^ hist.path[8:0];
    endfunction

    function logic [10:0] tagged_tag(int unsigned k, logic [VADDR_W-1:0] start, hist_ckpt_t hist);
      int unsigned width = TagWidth[k];
      logic [10:0] mask = 11'((1 << width) - 1);
      logic [10:0] start_bits = 11'(start >> 10);
      logic [10:0] start_rotated = 11'({start[8:1], start[9]});
      logic [10:0] fold_tag = hist.folds[FoldIndex[k]].tag;
      logic [10:0] fold_short = 11'(hist.folds[FoldIndex[k]].tag_short) & (mask >> 1);
      return (start_bits ^ start_rotated ^ fold_tag ^ (fold_short << 1)) & mask;
    endfunction

    function void sweep_row(int unsigned row);
      for (int unsigned t = 0; t <= Tagged; t++) table_q[t][row] = '0;
    endfunction

    // Apply one table's write with its field enables
    function void write(int unsigned t, itt_write_t wr);
      itt_entry_t entry;
      if (!wr.valid) return;
      entry = table_q[t][wr.row];
      if (t == 0) begin
        if (wr.target_we) begin
          entry.valid  = wr.data.valid;
          entry.target = wr.data.target;
        end
        if (wr.ctr_we) entry.ctr = wr.data.ctr;
      end else begin
        if (wr.tag_we) begin
          entry.valid = wr.data.valid;
          entry.tag   = wr.data.tag & 11'((1 << TagWidth[t]) - 1);
        end
        if (wr.target_we) entry.target = wr.data.target;
        if (wr.ctr_we) entry.ctr = wr.data.ctr;
        if (wr.u_we) entry.u = wr.data.u;
      end
      table_q[t][wr.row] = entry;
    endfunction

    function lookup_t lookup(logic [VADDR_W-1:0] start, hist_ckpt_t hist);
      lookup_t     result;
      itt_entry_t  base;
      int          alt;
      bit          alt_exists;
      itt_target_t alt_target;

      result.row[0] = base_row(start);
      base = table_q[0][result.row[0]];
      result.base_valid = base.valid;
      result.provider = 0;
      result.swept_zero_tags = 0;
      for (int unsigned k = 1; k <= Tagged; k++) begin
        itt_entry_t entry;
        result.row[k] = tagged_row(k, start, hist);
        result.tag[k] = tagged_tag(k, start, hist);
        entry = table_q[k][result.row[k]];
        result.hit[k] = entry.valid && (entry.tag == result.tag[k]);
        result.u[k] = entry.u;
        if (result.hit[k]) result.provider = k;
        if (!entry.valid && entry.tag == 0 && result.tag[k] == 0) result.swept_zero_tags++;
      end

      // Without a hit the base entry decides alone
      if (result.provider == 0) begin
        result.provider_entry = base;
        result.alt = 0;
        result.alt_target = base.target;
        result.alt_differs = 1'b0;
        result.used = base.valid ? 0 : 7;
        result.used_target = base.valid ? base.target : '0;
        return result;
      end

      // Find altpred below the provider
      alt = -1;
      for (int k = int'(result.provider) - 1; k >= 1; k--) begin
        if (result.hit[k]) begin
          alt = k;
          break;
        end
      end
      result.alt = (alt < 0) ? 0 : alt;
      result.alt_target = table_q[result.alt][result.row[result.alt]].target;
      if (alt < 0 && base.valid) alt = 0;
      alt_exists = alt >= 0;
      alt_target = alt_exists ? table_q[alt][result.row[alt]].target : '0;

      result.provider_entry = table_q[result.provider][result.row[result.provider]];
      result.alt_differs = !alt_exists || (alt_target != result.provider_entry.target);
      if (result.provider_entry.ctr == 0 && alt_exists) begin
        result.used = alt;
        result.used_target = alt_target;
      end else begin
        result.used = result.provider;
        result.used_target = result.provider_entry.target;
      end
      return result;
    endfunction
  endclass

endpackage
