// Return stack reference model

package ras_tb_pkg;
  import dif_pkg::*;

  typedef logic [RAS_ADDR_W-1:0] addr_t;

  // Speculative stack as a list of entries, deepest first, with the push that made each one
  class ras_state;
    addr_t addrs[$];
    int    seqs [$];
    int    pos;
    int    nseq;

    function ras_state copy();
      ras_state other;
      other       = new();
      other.addrs = addrs;
      other.seqs  = seqs;
      other.pos   = pos;
      other.nseq  = nseq;
      return other;
    endfunction

    function int depth();
      return addrs.size();
    endfunction

    // Push, dropping the deepest entry of a full stack
    function void push(addr_t addr);
      if (addrs.size() == RAS_DEPTH) begin
        addrs.delete(0);
        seqs.delete(0);
      end
      addrs.push_back(addr);
      seqs.push_back(nseq);
      nseq++;
      pos = (pos + 1) % RAS_SLOTS;
    endfunction

    // Pop, leaving an empty stack as it is
    function void pop();
      if (addrs.size() != 0) begin
        void'(addrs.pop_back());
        void'(seqs.pop_back());
        pos = (pos + RAS_SLOTS - 1) % RAS_SLOTS;
      end
    endfunction

    function void apply(ras_op_e op, addr_t addr);
      case (op)
        RAS_PUSH: push(addr);
        RAS_POP:  pop();
        RAS_SWAP: begin
          pop();
          push(addr);
        end
        default:  ;
      endcase
    endfunction

    // The top names its push while that push has not committed
    function ras_ckpt_t ckpt(int cseq);
      ras_ckpt_t value;
      value       = '0;
      value.pos   = RAS_POS_W'(pos);
      value.depth = RAS_DEPTH_W'(addrs.size());
      value.nseq  = RAS_SEQ_W'(nseq);
      if (addrs.size() != 0 && seqs[$] >= cseq) begin
        value.top.valid = 1'b1;
        value.top.seq   = RAS_SEQ_W'(seqs[$]);
      end
      return value;
    endfunction

    function bit full(int cseq);
      return (nseq - cseq) >= RAS_INFLIGHT;
    endfunction
  endclass

  // One block in flight: its state before its own operation, and its final operation
  class ras_block;
    ras_state  saved;
    ras_ckpt_t ckpt;
    ras_op_e   op;
    addr_t     addr;
    int        first_seq;
  endclass

  // Operation mix of one traffic phase
  class ras_profile;
    string       name;
    int unsigned fire_pct;
    int unsigned push_pct;
    int unsigned pop_pct;
    int unsigned repair_pct;
    int unsigned commit_pct;

    function new(string name, int unsigned fire_pct, int unsigned push_pct, int unsigned pop_pct,
                 int unsigned repair_pct, int unsigned commit_pct);
      this.name       = name;
      this.fire_pct   = fire_pct;
      this.push_pct   = push_pct;
      this.pop_pct    = pop_pct;
      this.repair_pct = repair_pct;
      this.commit_pct = commit_pct;
    endfunction
  endclass

endpackage
