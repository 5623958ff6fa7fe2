Interface
=========

This page specifies what you see at the ports of ``dif_ifu_top``. Every
type named here is declared in the package ``dif_pkg`` (``rtl/dif_pkg.sv``),
and every width follows from its parameters. A testbench that drives the
ports as described here, and checks the outputs against these rules, needs
nothing else.

Clock and reset
---------------

The block has one clock, ``clk_i``, at 384 MHz, and one active-low
asynchronous reset, ``rst_ni``, which is released synchronously to
``clk_i`` by the integrator. While ``rst_ni`` is low every control register
is held in its reset state, every valid and ready output is low, and no
input transfer is taken. The rename bus also stays empty in the first
cycle after ``rst_ni`` rises. The AXI partner, the TLB and the back end
must be reset together with the block. The hart ID and the reset vector
must be stable while ``rst_ni`` is high.

After reset the prediction side writes every predictor table to its reset
value (the sweep, see :doc:`predictors`). Fetch starts at ``reset_vector_i``
in the cycle after the sweep ends. The redirect port is ready from the first
cycle after reset. A redirect accepted during the sweep replaces the reset
vector, and fetch then starts at its target when the sweep ends.

Parameter
---------

``dif_ifu_top`` has one parameter, ``U_RESET_PERIOD``, the number of TAGE
updates between useful-counter resets (262,144 by default). A test build
may lower it to no less than 128.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - logic
     - Core clock.
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous reset, active low.
   * - ``hart_id_i``
     - in
     - ``[XLEN-1:0]``
     - Hart ID. Its low 8 bits seed the TAGE allocation LFSR (see
       :doc:`predictors`).
   * - ``reset_vector_i``
     - in
     - ``[VADDR_W-1:0]``
     - First fetch address after reset, even.
   * - ``uop_valid_o``
     - out
     - ``[BUS_SLOTS-1:0]``
     - Valid per slot of the rename bus. Always contiguous from slot 0.
   * - ``uop_o``
     - out
     - ``uop_t [BUS_SLOTS-1:0]``
     - Micro-ops, slot 0 oldest.
   * - ``uop_ready_i``
     - in
     - logic
     - Rename takes every valid slot of the group in a cycle with this high.
   * - ``redirect_valid_i``
     - in
     - logic
     - Redirect request.
   * - ``redirect_ready_o``
     - out
     - logic
     - Redirect accepted in a cycle with valid and ready high.
   * - ``redirect_i``
     - in
     - ``redirect_t``
     - Redirect payload.
   * - ``commit_valid_i``
     - in
     - logic
     - Commit of one fetch block. Always taken.
   * - ``commit_i``
     - in
     - ``commit_t``
     - Commit payload.
   * - ``axi_ar_valid_o``, ``axi_ar_ready_i``, ``axi_ar_o``
     - out, in, out
     - ``axi_ar_t``
     - AXI4 read address channel.
   * - ``axi_r_valid_i``, ``axi_r_ready_o``, ``axi_r_i``
     - in, out, in
     - ``axi_r_t``
     - AXI4 read data channel.
   * - ``tlb_req_valid_o``, ``tlb_req_ready_i``, ``tlb_req_o``
     - out, in, out
     - ``tlb_req_t``
     - Miss request to the core's shared TLB.
   * - ``tlb_resp_valid_i``, ``tlb_resp_i``
     - in, in
     - ``tlb_resp_t``
     - Response to the outstanding miss.
   * - ``priv_i``
     - in
     - ``priv_e``
     - Current privilege mode.
   * - ``satp_i``
     - in
     - ``[XLEN-1:0]``
     - The satp CSR (mode, ASID, root PPN).
   * - ``events_o``
     - out
     - ``perf_events_t``
     - One pulse per event per cycle.
   * - ``trace_o``
     - out
     - ``trace_t``
     - Prediction trace for verification. An integrator may leave it open.

Fetch blocks and offsets
------------------------

A fetch block starts at any even address and covers the 16 parcels
(32 bytes) that follow it. It ends at the last parcel of its first
predicted-taken branch, or at the end offset recorded by its BTB entry, or
after its 16th parcel. An instruction belongs to the block that holds its
last parcel. A 32-bit instruction that starts in parcel 15 therefore belongs
to the next block, which then has a carry-in. The first block after a
back-end redirect or a taken branch never has one. The first block after an
override or a predecode redirect can have one, when the corrected block
falls through to it. Every offset at the ports is the
offset of an instruction's last parcel from its block's start, from 0
to 15.

Upper address bits
------------------

Fetch addresses are 64 bits wide. The predictors, the FTQ's address fields
and the address fields of the rename bus keep bits 47 to 0 only, and bits
63 to 48 of every block start are formed as follows, in Bare, Sv39 and
Sv48 alike:

1. The first block after reset takes them as zero, because
   ``reset_vector_i`` has 48 bits. A back-end redirect accepted before that
   block, during the sweep, replaces it, and rule 2 applies.
2. The first block after an accepted back-end redirect takes them from
   the redirect's ``target_hi``.
3. Every other block start ``S`` is formed from the 64-bit start ``P`` of
   the block before it in FTQ order, which is the block whose prediction,
   override (P2, P3 or P4) or predecode correction named ``S``. ``S`` is
   the 64-bit address with the given bits 47 to 0 that lies nearest to
   ``P``, that is ``S = P + sext48(S[47:0] - P[47:0])`` modulo 2^64, where
   ``sext48`` sign-extends the 48-bit difference. A difference of exactly
   2^47 counts as negative.

Sequential fetch and every direct target (branch or JAL) therefore land on
the architectural 64-bit address in every mode. This includes the wrap
from 2^64 - 32 to 0 and the step from 2^48 - 32 to 2^48, where Bare
translation takes the access fault of an address with bits 63 to 48 set
(``exc_tval`` 0x0001_0000_0000_0000 for the first instruction there). Bare
code between 2^47 and 2^48 runs without a fault. Under Sv39 and Sv48 a
predicted jump between the two halves of the address space reaches the
right half when it is less than 2^47 away, measured across zero.

Every address inside a block is the 64-bit block start plus its distance
from the start. The second line and page of a block that crosses 2^48 or
wraps past 2^64 are translated and checked with the carried bits 63 to 48,
and ``exc_tval`` of a fault there holds the carried address.

An indirect target 2^47 or more away from its block start, which Bare
translation and Sv48 allow (for example from 0x0000_7fff_0000_0000 to
0xffff_8000_0000_0000 under Sv48, or from 0x8000_0000 to
0x0000_8000_8000_0000 under Bare), is fetched with the wrong bits 63 to
48. The back
end sees the wrong 64-bit ``pred_target`` and redirects with the right
``target_hi``, so the jump costs a mispredict and no wrong micro-op is
delivered as correct.

A back end recovers bits 63 to 48 of ``pc`` and ``pred_target`` by the
same rule. Let ``D`` be the distance of an instruction from its block
start, ``2 * offset`` for a compressed instruction and ``2 * offset - 2``
for a 32-bit one (``-2`` for a carried instruction). Bits 47 to 0 of the
block start are ``pc - D``. The 64-bit block start follows by rule 3 from
the 64-bit start of the block before it in FTQ order, or is the redirect
target for the first block after a back-end redirect (the reset vector
after reset). A block that delivers no micro-op of its own holds only the
first half of an instruction carried out to the next block, at its start,
so its start is the ``pc`` of that carried micro-op. The 64-bit ``pc`` is the 64-bit block start plus ``D``, a
64-bit add whose carry or borrow reaches bit 48. The 64-bit
``pred_target`` follows by rule 3 from the micro-op's 64-bit block start.
``exc_tval`` of an exception micro-op always holds the full 64-bit
address.

Rename bus
----------

The bus carries up to eight micro-ops per cycle in program order along the
predicted path, slot 0 oldest, with ``uop_valid_o`` contiguous from slot 0.
While ``uop_ready_i`` is low the group is held unchanged, except that an
accepted redirect can withdraw it. Each instruction gives exactly one
micro-op. A slot whose valid bit is low carries no defined micro-op.

.. list-table:: Fields of ``uop_t``
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``pc``
     - Bits 47 to 0 of the address of the instruction's first parcel (see
       Upper address bits). For a carried instruction this lies in the
       previous block.
   * - ``ftq_idx``, ``offset``
     - The block that holds the instruction and its end-parcel offset.
   * - ``block_last``
     - Set on the last micro-op delivered from the block: the instruction
       that ends at its final end offset, the one before a carried-out
       first half, or an exception micro-op that ends the block early.
   * - ``rvc``
     - The instruction is compressed.
   * - ``raw``
     - Encoding as fetched. A compressed instruction is in ``raw[15:0]``
       with ``raw[31:16]`` zero.
   * - ``op``, ``fu``
     - Operation and functional unit, see the decode rules below.
   * - ``rd_type``, ``rd``
     - Destination. ``REG_INT`` when an integer register other than x0 is
       written, ``REG_FP`` when a floating-point register is written, else
       ``REG_NONE`` with ``rd`` zero.
   * - ``rs1_type`` to ``rs3_type``, ``rs1`` to ``rs3``
     - Sources. The register file of every source operand of the format,
       x0 included, else ``REG_NONE`` with the number zero.
   * - ``imm``
     - Immediate, see below.
   * - ``rm``
     - ``funct3`` of instructions with major opcode OP-FP, MADD, MSUB,
       NMSUB and NMADD, else zero.
   * - ``aq``, ``rl``
     - Bits 26 and 25 of an AMO, LR or SC, else zero.
   * - ``br_kind``
     - Kind of control transfer, see below.
   * - ``pred_taken``, ``pred_target``
     - Predicted direction of this instruction and the predicted address of
       the next instruction on the predicted path. ``pred_taken`` is set
       only on the instruction that ends at the block's final end offset
       when the block's final prediction is taken, and ``pred_target`` is
       then the block's predicted target. Otherwise ``pred_target`` is
       ``pc`` plus the instruction's length. Both carry bits 47 to 0.
   * - ``exc_valid``, ``exc_cause``, ``exc_tval``
     - Exception micro-op, see below.

The prediction fields and ``block_last`` of a micro-op are those of its
block after any predecode correction, so they never change once the
micro-op is on the bus. Predecode's correction of a block on the decode
path is taken as a redirect (``redirect_predecode``) before the block's
first micro-op is on the bus. The first block after a back-end redirect
can be served from the micro-op cache before its bytes arrive, and its
correction is then taken in the cycle after its first micro-ops are on the
bus. A checker must accept that order and compare those micro-ops with
the corrected prediction, not with the final prediction that preceded it.
A back-end redirect of the same or an older block in that cycle wins the
arbitration, and the correction is then dropped. The block's FTQ entry
keeps its uncorrected prediction, rewritten in end, taken flag and target
by the back-end redirect as usual, and history repair and training use
that entry. Micro-ops of the block that are already on the bus keep the
corrected prediction, so a checker compares them with the program's path
alone.

Decode rules
~~~~~~~~~~~~

Compressed instructions are expanded first and decode exactly as the
instruction they expand to (C.NOP as ADDI x0, x0, 0, C.JR as
JALR x0, 0(rs1), C.JALR as JALR x1, 0(rs1), C.EBREAK as EBREAK). Only
``raw`` and ``rvc`` show the compressed form.

.. list-table:: Immediate
   :header-rows: 1
   :widths: 40 60

   * - Instructions
     - ``imm``
   * - I, S, B and J formats, loads and stores of both register files
     - The sign-extended immediate in bytes (low 32 bits)
   * - LUI, AUIPC
     - ``{inst[31:12], 12'b0}``
   * - Shifts by an immediate
     - The shift amount, zero-extended
   * - CSR instructions
     - ``imm[11:0]`` the CSR number, ``imm[16:12]`` the zimm field of the
       immediate forms (zero for the register forms)
   * - FENCE
     - ``inst[31:20]`` zero-extended
   * - Everything else, FENCE.I, ECALL, EBREAK, MRET, SRET, WFI,
       SFENCE.VMA, AMO, LR and SC included
     - Zero

.. list-table:: Sources by class (others ``REG_NONE``)
   :header-rows: 1
   :widths: 50 50

   * - Instructions
     - Sources
   * - LUI, AUIPC, JAL, FENCE, FENCE.I, ECALL, EBREAK, MRET, SRET, WFI,
       CSR immediate forms
     - none
   * - JALR, integer and FP loads, OP-IMM, OP-IMM-32, CSR register forms,
       LR
     - rs1 integer
   * - Branches, integer stores, OP, OP-32, M, AMO, SC, SFENCE.VMA
     - rs1 and rs2 integer
   * - FSW, FSD
     - rs1 integer, rs2 FP
   * - FMADD, FMSUB, FNMSUB, FNMADD
     - rs1, rs2, rs3 FP
   * - Other OP-FP with two operands (FADD to FMAX, FEQ, FLT, FLE)
     - rs1 and rs2 FP
   * - FSQRT, FCLASS, FMV.X.W, FMV.X.D, FCVT with an FP source
     - rs1 FP
   * - FCVT with an integer source, FMV.W.X, FMV.D.X
     - rs1 integer

The destination register file follows the result: FP for FP loads, the
FMA group, OP-FP arithmetic, FCVT to FP and FMV to FP; integer for FEQ,
FLT, FLE, FCLASS, FMV to integer and FCVT to integer; none for stores,
branches, FENCE, FENCE.I, ECALL, EBREAK, MRET, SRET, WFI and SFENCE.VMA.

.. list-table:: Functional unit
   :header-rows: 1
   :widths: 50 50

   * - Instructions
     - ``fu``
   * - LUI, AUIPC, OP-IMM, OP-IMM-32, OP and OP-32 without M
     - ``FU_ALU``
   * - MUL group
     - ``FU_MUL``
   * - DIV and REM group
     - ``FU_DIV``
   * - Integer and FP loads, LR
     - ``FU_LOAD``
   * - Integer and FP stores
     - ``FU_STORE``
   * - SC and AMOs
     - ``FU_AMO``
   * - Conditional branches
     - ``FU_BRANCH``
   * - JAL, JALR
     - ``FU_JUMP``
   * - CSR instructions
     - ``FU_CSR``
   * - FENCE, FENCE.I, SFENCE.VMA
     - ``FU_FENCE``
   * - ECALL, EBREAK, MRET, SRET, WFI
     - ``FU_SYSTEM``
   * - FMADD, FMSUB, FNMSUB, FNMADD
     - ``FU_FMA``
   * - FDIV, FSQRT
     - ``FU_FDIV``
   * - Other OP-FP
     - ``FU_FPU``
   * - Exception micro-ops
     - ``FU_NONE``

Branch kinds: conditional branches are ``BR_COND``. JAL is ``BR_CALL``
when rd is x1 or x5 and ``BR_JUMP`` otherwise. JALR follows the
return-address stack hints of *The RISC-V Instruction Set Manual, Volume I:
Unprivileged Architecture*, section 2.5.1 (Unconditional Jumps), with x1
and x5 as the link registers. It is ``BR_SWAP`` when rd and rs1 are
different link registers (a coroutine swap), else ``BR_ICALL`` when rd is
a link register, else ``BR_RET`` when rs1 is a link register, else
``BR_IJUMP``. Every other instruction is ``BR_NONE``. These are the kinds
that the predictor uses for the same instruction, and a micro-op gives the
same kind whether it was decoded or came from the micro-op cache.

Illegal encodings give an exception micro-op with ``EXC_ILLEGAL`` and the
encoding in ``exc_tval`` (zero-extended, 16 bits for a compressed one).
These encodings are illegal:

* every encoding that RV64IMAFDC with Zicsr, Zifencei and the privileged
  MRET, SRET, WFI and SFENCE.VMA does not define, the all-zero parcel
  included;
* the reserved compressed encodings (C.ADDI4SPN with a zero immediate,
  C.LWSP and C.LDSP with rd x0, C.JR with rs1 x0, C.LUI and C.ADDI16SP with
  a zero immediate, C.ADDIW with rd x0, quadrant 0 with funct3 100, and the
  C.SUBW group with funct2 10 or 11);
* shifts of the -W forms with ``inst[25]`` set;
* FP formats other than S and D;
* a rounding mode of 5 or 6 on every instruction with an rm field,
  conversions that never round included;
* nonzero fields that the ISA fixes to zero (rs2 of LR, FSQRT, FMV and
  FCLASS, rs2 values of the FCVT group that select no conversion, rd of
  SFENCE.VMA, and every field of ECALL, EBREAK, MRET, SRET and WFI beyond
  their exact encodings);
* encodings whose low bits mark a 48-bit or longer instruction.

FENCE and FENCE.I ignore their reserved fields, so those forms are legal.
Hints that the ISA defines are legal and decode as their base instruction.

An exception micro-op has ``op`` ``OP_EXCEPTION``, ``fu`` ``FU_NONE``,
every register type ``REG_NONE``, ``imm`` zero, ``br_kind`` ``BR_NONE`` and
``block_last`` set, and no later micro-op of its block is delivered. Its
``pc``, ``raw``, ``rvc`` and ``offset`` describe the instruction it
replaces. Its ``rm``, ``aq``, ``rl``, ``pred_taken`` and ``pred_target``
carry no meaning. For a fetch fault whose instruction cannot be delimited,
the micro-op takes the offset of the faulting instruction's first parcel,
and ``raw`` holds what was fetched (zero for parcels that were not).

Fetch faults
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Condition
     - ``exc_cause``
     - ``exc_tval``
   * - Fetch address not canonical for Sv39 or Sv48 (bits 63 to 38 (Sv39)
       or 63 to 47 (Sv48) not all equal), in S or U mode with translation
     - ``EXC_FETCH_PAGE``
     - The address of the first faulting byte
   * - Page without execute permission, a U page in S mode, or an S page in
       U mode
     - ``EXC_FETCH_PAGE``
     - The address of the first faulting byte
   * - TLB response with a page fault
     - ``EXC_FETCH_PAGE``
     - The address of the first faulting byte
   * - TLB response with an access fault, or AXI SLVERR or DECERR
     - ``EXC_FETCH_ACCESS``
     - The address of the first faulting byte
   * - Bare translation (M mode, or satp mode Bare) with any of address
       bits 63 to 48 set
     - ``EXC_FETCH_ACCESS``
     - The address of the first faulting byte

The first faulting byte is the instruction's address, or, for a 32-bit
instruction whose second half alone lies in a faulting page or line, the
address of that second half. Note that Bare fetch is limited to the low
256 TiB. A fault in the second
line or page of a block matters only to the instructions that use its
bytes.

Redirect
--------

A redirect is accepted in a cycle with ``redirect_valid_i`` and
``redirect_ready_o`` high. The payload must be stable while valid is high
and ready low. ``target`` and ``target_hi`` give the full 64-bit address at
which fetch resumes, and the blocks that follow take their bits 63 to 48
as Upper address bits gives. ``ftq_idx`` and ``offset`` name the
instruction that causes the redirect.

.. list-table:: Causes
   :header-rows: 1
   :widths: 25 75

   * - ``cause``
     - Effect on the named block
   * - ``CAUSE_MISPREDICT``
     - The named instruction stays. The block is cut after it, and
       ``taken`` gives its actual direction.
   * - ``CAUSE_FENCE_I``
     - The named instruction stays and the block is cut after it. The
       instruction cache and micro-op cache are invalidated, see below.
   * - ``CAUSE_SFENCE_VMA``
     - The named instruction stays and the block is cut after it. The ITLB
       entries that the operands select are invalidated and the micro-op
       cache is cleared.
   * - ``CAUSE_EXCEPTION``, ``CAUSE_TRAP_RETURN``, ``CAUSE_REPLAY``
     - The block is cut before the named instruction. At offset zero the
       block itself is flushed.

Every block younger than the named block is flushed, and every micro-op
younger than the named instruction that has not been accepted by rename is
withdrawn. A redirect always flushes the whole fetch side, so no micro-op
that was in the block when the redirect was accepted reaches the bus
afterwards.

``redirect_ready_o`` is low during reset and in a cycle where the FTQ holds
all 65 of its entries and the redirect names the youngest, because such a
redirect would leave no entry for the next block. It rises in the cycle
after a commit frees the oldest entry. It is high in every other cycle.

When the FTQ holds no block (after reset, or after every block has been
committed or flushed), ``ftq_idx`` and ``offset`` are ignored and fetch
restarts at the target. A redirect that names an entry the FTQ does not
hold, while it holds some, is a protocol error: an assertion reports it and
the redirect is ignored.

SFENCE.VMA operands: with ``sfence_addr_valid`` low and
``sfence_asid_valid`` low, every ITLB entry is invalidated. With only the
ASID valid, the non-global entries of that ASID. With only the address
valid, every entry that maps ``sfence_vaddr``. With both, the non-global
entries of that ASID that map the address.

Commit
------

The back end commits each block once, in FTQ order, after every
instruction of it has committed or after the block was cut by a redirect.
``committed`` has a bit set at the end offset of every committed
instruction of the block, and ``taken`` a bit at the end offset of a taken
control transfer, which is then the block's last committed instruction.
``target`` is that transfer's actual target. A block whose committed mask
is empty is still committed. Commit is always taken, and one block can
commit every cycle. A commit that names an entry other than the oldest is a
protocol error, reported by an assertion and ignored.

A redirect and a commit of the same entry in one cycle both take effect:
the redirect cuts the block and flushes the younger ones, and the commit
retires it.

AXI4 read master
----------------

Every fill is one two-beat INCR burst of 256-bit beats for one 64-byte
line: ``len`` 1, ``size`` 5, ``burst`` INCR, ``cache`` 4'b0010, ``prot``
3'b100 (instruction, unprivileged, secure), and ``addr`` aligned to 64
bytes. Each of the ten fill buffers has its own ``id`` (0 to 9), and at
most one burst per ID is outstanding. Bursts of different IDs may return in
any order and their beats may interleave. The lower beat of the line comes
first. ``axi_r_ready_o`` is high whenever the block is out of reset. A
SLVERR or DECERR on either beat makes the whole line an error: it is not
installed, and the demand fetch that waits on it gets an access-fault
micro-op.

TLB miss port
-------------

The ITLB sends one request at a time, and waits for the response. A request
is accepted in a cycle with ``tlb_req_valid_o`` and ``tlb_req_ready_i``
high, and its payload is stable while valid is high. Once raised,
``tlb_req_valid_o`` stays high until the request is accepted. The response
comes in a later cycle, one cycle with ``tlb_resp_valid_i`` high, and
carries the leaf's PPN, the page level (0 for 4 KiB, 1 for 2 MiB, 2
for 1 GiB, 3 for 512 GiB), and the X, U and G bits, or a page fault or
access fault. The walker resolves A and D bits itself and returns a page
fault where it does not set them. A response that arrives after an
SFENCE.VMA accepted after its request is used for the waiting fetch and not
installed. A response with no outstanding request is a protocol error.

Privilege and satp
------------------

Fetch translates in S and U mode when the satp mode is Sv39 or Sv48, and
uses the address as physical in M mode or with a Bare satp. A change of
``priv_i`` or ``satp_i`` applies from its own cycle on to every ITLB
lookup, to every TLB request first offered and to the check of every TLB
response. The back end must redirect after such a change, so no block
fetched under the old setting is delivered on the correct path.

Performance events
------------------

Each bit of ``events_o`` pulses for one cycle per event. Bit 0 is the last
field of ``perf_events_t``, and the register header gives the same bit
numbers.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Bit
     - Event
     - Pulse
   * - 20
     - ``uop_cache_committed``
     - A commit was taken of a block whose micro-ops came from the
       micro-op cache. It pulses in the same cycle as ``block_committed``.
   * - 19
     - ``block_predicted``
     - A block entered P1 and took an FTQ entry.
   * - 18, 17, 16
     - ``override_p2``, ``override_p3``, ``override_p4``
     - A later stage changed a block's prediction.
   * - 15, 14
     - ``redirect_backend``, ``redirect_predecode``
     - A redirect from that source was taken.
   * - 13
     - ``ftq_full``
     - P1 waited because the FTQ had fewer than two free entries.
   * - 12
     - ``ras_full``
     - P1 waited because every entry of the return stack's in-flight
       buffer was in flight.
   * - 11
     - ``l2_read_lost``
     - A block took its FTQ entry in a cycle in which an L2 BTB update
       held the port for its read or write, so it got no L2 lookup.
   * - 10, 9
     - ``icache_access``, ``icache_miss``
     - A demand lookup, and one that missed.
   * - 8, 7
     - ``itlb_access``, ``itlb_miss``
     - A demand translation, and one that missed.
   * - 6, 5
     - ``fill_issued``, ``prefetch_issued``
     - A demand fill or a prefetch fill sent its burst.
   * - 4
     - ``uop_cache_access``
     - Pulses in the cycle after a block is accepted in F1 and kept by any
       flush of that cycle, when its micro-op cache lookup was made, that
       is when no micro-op cache fill wrote in that cycle. Once per block.
   * - 3
     - ``uop_cache_hit``
     - Pulses in the cycle after the first F2 cycle of a block whose
       micro-op cache compare hit by the rule of :doc:`fetch`, unless a
       flush dropped the block in that F2 cycle. Once per block, and only
       for a block counted by ``uop_cache_access``. It counts tag hits on
       any path, so it also counts a hit that is withdrawn because its
       bytes fault and a hit that delivery does not use.
   * - 2
     - ``bus_stall``
     - Valid micro-ops waited on ``uop_ready_i``.
   * - 1
     - ``bus_empty``
     - No micro-op was valid on the bus.
   * - 0
     - ``block_committed``
     - A commit was taken.

Bits 10 to 3 pulse one cycle after their event, every other bit in the
cycle of its event.

Micro-op cache hit rate
~~~~~~~~~~~~~~~~~~~~~~~

The hit rate of the micro-op cache is ``uop_cache_committed`` divided by
``block_committed``. Only a block on the correct path commits, and it
commits once, so the rate is the share of correct-path blocks whose
micro-ops the micro-op cache supplied, each block counted once. A block
whose micro-ops come from the cache takes every one of them from it. A
committed block that a back-end redirect cut inside the block counts by
the path of the micro-ops it delivered before the cut.

The FTQ keeps one bit per entry for this (see :doc:`ftq`). It is
cleared when the entry is allocated and written with every predecode
information of the entry, set when that information comes from the
block's micro-op cache lines, that is when delivery takes the cached
block, and cleared when it comes from predecode.

``uop_cache_hit`` over ``uop_cache_access`` is not a hit rate of
delivered blocks. It also counts wrong-path blocks, withdrawn hits and
hits that delivery declines, and it leaves out blocks whose lookup was
lost to a fill write.

Verification trace
------------------

``trace_o`` reports, each cycle, the block that entered P1 with its FTQ
index and its P1 prediction (``alloc_*``), the block whose prediction
became final with that prediction (``final_*``), the redirect or override
that won arbitration with its source, block and next fetch address
(``redirect_*``), the committed block that training took (``train_*``),
the FTQ's oldest entry (``head``) and whether the post-reset sweep is
running. With them come the block's history checkpoint, each slot's TAGE
altpred, and the allocations, decays and useful-counter resets of TAGE
training. The exact cycle of each is given in :doc:`predictors`.
``bus_cached`` has a bit set for each slot of the rename bus in the same
cycle whose micro-op came from the micro-op cache, so you can count the
micro-ops that rename takes from each path.

The trace also shows the micro-op cache's side of each block, so that a
testbench can tell why a block did not come from the cache.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``resp_valid``, ``resp_idx``
     - Delivery took a block from fetch in this cycle, and its FTQ index.
   * - ``resp_uc_hit``, ``resp_no_fill``, ``resp_uc_carry_in``,
       ``resp_uc_covered``
     - ``hit``, ``no_fill``, ``carry_in`` and ``covered`` of the block's
       ``uc`` record, after any withdraw.
   * - ``resp_ppn``, ``resp_split``, ``resp_fault_lo``, ``resp_fault_hi``
     - ``ppn_lo``, ``split`` and the ``valid`` bits of ``fault_lo`` and
       ``fault_hi`` of the block.
   * - ``uc_fill_valid``, ``uc_fill_start``, ``uc_fill_carry_in``,
       ``uc_fill_ppn``, ``uc_fill_end``, ``uc_fill_count``
     - Delivery offered a fill in this cycle, with its block start,
       carry-in flag, physical page, end offset and micro-op count.
   * - ``uc_fill_go``
     - The buffered fill writes the micro-op cache in this cycle.
   * - ``uc_busy_skip``, ``uc_busy_skip_idx``
     - A block that could be filled passed from F3 to F4 while both fill
       collectors were busy, and its FTQ index.

Collisions
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Redirect and commit of the same entry in one cycle
     - Both take effect, see Commit.
   * - Back-end redirect, predecode redirect and P2, P3 or P4 overrides in
       one cycle
     - The one naming the oldest instruction wins, compared by FTQ age and
       then offset. The others are dropped, because the winner flushes
       them or they name a younger block.
   * - Fill write, prefetch probe and demand fetch on one cache array
     - Demand fetch first. A fill write takes each data bank in a cycle in
       which the fetch lookup does not read it, or the arrays after
       waiting 4 cycles, and then the fetch waits one cycle. A probe takes
       a cycle in which the lookup does not read the tags. Neither takes
       the first cycle after a redirect.
   * - Two misses on one line, demand or prefetch
     - One fill buffer and one burst serve both. A demand miss merges into
       the buffer of the first. A prefetch miss is dropped, also when a
       demand part requests its line in the same cycle.
   * - FENCE.I with fills open, data arrived or not
     - Every open buffer discards its line, merges no new miss and is freed
       after its last beat. A new miss to the same line takes a new buffer
       and ID.
   * - Micro-op cache fill and lookup in one cycle
     - The fill writes, and the block read for F1 in that cycle makes no
       lookup. It goes through decode and is not filled. The first block
       after a redirect always makes its lookup, and the fill waits for
       it, see :doc:`fetch`.
   * - FENCE.I or SFENCE.VMA while the micro-op cache supplies a block, or
       with a fill pending
     - The redirect flushes the block. Every pending fill and every fill
       offered in the redirect's cycle or the next is dropped, and no
       lookup after the redirect finds a line written before it.
   * - SFENCE.VMA while a TLB response is in flight
     - The response serves the waiting fetch if that fetch is still
       wanted, and is not installed.
   * - Redirect during the post-reset sweep
     - Accepted. Fetch starts at its target when the sweep ends.
   * - Redirect naming the youngest entry of a full FTQ
     - Accepted when at most 64 entries are held, and the next block takes
       the spare entry at the stated cost. With all 65 held it waits on
       ``redirect_ready_o``, see Redirect.

Costs
-----

Costs are stated and checked in :doc:`costs`.
