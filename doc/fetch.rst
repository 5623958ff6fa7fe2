Fetch side
==========

``dif_fetch`` turns each fetch request into the 16 parcels that follow the
block start. It runs two stages. In F1, the cycle the request is accepted,
the ITLB compares the block's one or two pages with its entries and every
tag and data array is read. In F2, the next cycle, the hitting ITLB entry
gives the physical page, the tags of the block's one or two lines are
compared, the hitting ways are selected and the 32 bytes are aligned to the
block start. A block that hits in the ITLB and the cache is
offered on ``resp_o`` in F2, so you see it one cycle after acceptance.

A block is handled as two parts. The first part is the line and page of
the block start. The second part exists only when the block runs into the
next line (``start[5]`` set and ``start[4:1]`` not zero). Its parcels start
at ``split`` and it has its own page when ``page_cross`` is set. Each part
waits on its own translation and fill, and the block is offered once both
are final. The block waits for its second part even when its prediction
ends before ``split``, because the final end of the block is not known in
F2. Only a fault in the first part lets the block go without the second.

.. list-table:: Modules
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``dif_fetch``
     - Connections between the modules below
   * - ``dif_fetch_control``
     - F1 and F2 control, array arbitration, response, events
   * - ``dif_itlb``
     - 48 entries, two lookup ports, miss port, SFENCE.VMA
   * - ``dif_icache``
     - Tag and data arrays, valid bits, pseudo-LRU, tag compare
   * - ``dif_icache_fill``
     - Ten fill buffers, AXI4 read master, line install requests
   * - ``dif_prefetch``
     - Prefetch queue, tag probe and prefetch misses
   * - ``dif_uop_cache``
     - Micro-op cache lines, valid bits, lookup, way select and hit record
   * - ``dif_uop_cache_fill``
     - Micro-op cache fill buffer, duplicate check and way choice

Instruction cache
-----------------

The cache holds 32 KiB in 64 sets of 8 ways with 64-byte lines. It is
indexed by address bits 11 to 6, which lie inside the page, so virtual and
physical index agree and no alias can arise. The tag is the 44-bit
physical page number.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 22 26 52

   * - Array
     - Size
     - Organization
   * - Tags
     - 2 banks x 32 x 352
     - Bank by set parity, so a line and the next are read together. A
       row holds the 44-bit tags of the eight ways, way 0 in the low bits.
   * - Data
     - 2 banks x 8 ways x 64 x 256
     - Bank by half-line parity, so both half lines of a block are read
       together
   * - Valid bits
     - 64 x 8 flops
     - Cleared in one cycle by FENCE.I
   * - Pseudo-LRU
     - 64 x 7 flops
     - Tree per set, updated on every demand hit and every install

The data arrays go through ``dif_ram_1rw`` and the tag arrays through
``dif_ram_1r1w``. An install writes the tag of its way through the bit
mask and leaves the other seven ways of the row unchanged. Each data bank
takes one read or one write per cycle, because its RAMs are single-port.
The tag arrays take a read and a write in the same cycle, and a read of
the row being written returns the old row. A RAM wrapper keeps the word of
its last read at its output, so a bank that is not read again still shows
the row it read last. A line is installed into the first invalid way of
its set, else into the pseudo-LRU way.

Lookups
~~~~~~~

A demand lookup is the F1 read of an offered request or an F2 replay. For
a block that starts in line ``L`` it needs the rows below, with row
numbers taken modulo 64.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - ``start[5:1]``
     - Data bank 0
     - Data bank 1
     - Tags
   * - 0
     - Row ``L``
     - None
     - Line ``L``
   * - 1 to 15
     - Row ``L``
     - Row ``L``
     - Line ``L``
   * - 16
     - None
     - Row ``L``
     - Line ``L``
   * - 17 to 31
     - Row ``L+1``
     - Row ``L``
     - Lines ``L`` and ``L+1``

The arrays hold rows for later lookups. Each data bank holds the row of
its last read. The tag rows of the last lookup that read the tags, which
are those of its lines ``L`` and ``L+1``, are copied into registers. An
install drops a held data row when it writes its half line into that row,
and a held tag row when it writes its tag into that row. A tag row that
an install writes in the cycle of its read is not held. FENCE.I and reset
drop every held row, and a flush drops none.

A lookup reads the tag rows of lines ``L`` and ``L+1`` unless every line
it needs is held, and it reads each data bank that it needs at a row that
the bank does not hold. A lookup whose rows are all held reads no array.
In F2 the compare uses the held rows exactly as if they had been read, so
the block pays nothing for them. Every lookup samples the valid bits of
both sets and sees the arrays as they stood at the start of its cycle,
and its compare happens only in the cycle right after it.

On straight code whose lines are installed before the first lookup that
needs them, each block after the first reads at most one data bank, and
the tags are read at most once per line. A block at ``start[5:1]`` of 0 or
16 needs one bank. A block in between finds the half line that it shares
with the block before it held, and reads only the other bank. A line
installed after that first lookup drops the held rows of its set, so the
next block that needs them reads them again.

Stage timing
------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - F1
     - ITLB compare of the first page and, for a page-crossing block, of
       the next page. The lookup reads the rows that the block needs and
       the arrays do not hold (see Lookups). The valid bits of both sets
       are sampled.
   * - F2
     - ITLB entry read and checks, tag compare, way select and alignment. A
       part that hits is final. A part that missed the ITLB sends its TLB
       request. A part that missed the cache merges into a fill buffer or
       takes a free one.
   * - F2 wait
     - A part whose translation arrives is read again (replay) in the
       next cycle and compared in the cycle after. A part whose fill
       completes copies the line from the fill buffer into a hold register
       and is offered from there in the following cycle.

``fetch_req_ready`` is low while F2 holds a block that is not taken in the
same cycle, so a block stays in F2 until delivery takes it or a flush drops
it. A flush with ``all`` set, or one that names an older block, drops the
F2 block and any request offered in the same cycle. The named block itself
is kept. The flush of a P2 or P3 override has ``keep_next`` set, and a request
offered in that cycle for the block after the named one is then kept too,
because it is the override's new block.

In a flush cycle the F2 block reads the arrays again as in any other
cycle, and the read is lost if the flush drops the block. It takes a fill
buffer only if the flush keeps it. This keeps the flush off the array
enables, while a block that the flush keeps loses no cycle. In a flush
cycle ``fetch_req_ready`` is high only if F2 is empty, its block is taken,
the flush has ``all`` set, or the flush has ``keep_next`` set and drops the
F2 block. In the last case F1 takes the override's new block in the
override cycle itself. A forced install, a forced probe or a replay still
holds ``fetch_req_ready`` low, as in any other cycle, and so does an F2
block that waits on a translation or a fill under a back-end flush (see
Array arbitration).

Miss costs
----------

Cycle ``t`` is the cycle in which a redirect is accepted and ``flush`` is
valid. The first block after it is accepted in F1 at ``t+1``. The formulas
hold when delivery takes the block at once and the TLB port and AR channel
are ready.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Cycle
   * - ITLB and cache hit, block offered
     - ``t+2``
   * - ITLB hit and micro-op cache hit after a back-end redirect, block
       offered, whatever the instruction cache holds
     - ``t+2``
   * - ITLB miss, TLB request accepted (``q``)
     - ``t+2``
   * - ITLB hit, cache miss, fill address accepted (``a``)
     - ``t+3``
   * - ITLB miss, cache miss, fill address accepted
     - ``r+3``
   * - ITLB miss, block offered after the TLB response in cycle ``r``
     - ``r+2``
   * - Cache miss, block offered after the fill's last beat in cycle ``d``
     - ``d+2``, and ``t+2`` when ``d`` is ``t`` or earlier

A line whose last beat has arrived but which is not yet installed is
found in its fill buffer as if in an extra way. From the second cycle after
its last beat it counts as a hit, so the block is offered at the later of
``t+2`` (or ``r+2``) and ``d+2`` in every case.

For a block over two pages whose translations both miss, ``r`` is the
response to the second request. For a block over two missing lines, ``d``
is the last beat of the line that completes later, and the second line's
address follows the first one's by one cycle. A TLB response with a fault
gives the block at ``r+2`` with the fault. A translation of the block's
page installed in the cycle in which a translated block is in F1 counts as
a response at that cycle, and the block is offered at ``r+2`` as well. An
untranslated block ignores such an install, and so does a block whose first
page is not canonical, because its fault does not depend on the
translation. A response with a fault in that cycle is installed nowhere,
but it serves the block in the same way when it is for the block's page. If
a TLB request of a flushed block is still outstanding, the new request
waits for its response and is sent in the following cycle, unless it is for
the same page and no SFENCE.VMA came in between, in which case the
outstanding response serves only the new block's first request. When both
pages of the block missed at its lookup, the second page is requested in
the cycle after the first response.

Translation
-----------

Fetch translates when ``priv_i`` is S or U and the satp mode is Sv39 or
Sv48. In M mode, or with any other satp mode, the address is used as
physical and bits 63 to 48 must be zero. A change of ``priv_i`` or
``satp_i`` applies as :doc:`interface` states (Privilege and satp).

Each part is checked in this order, and the first match gives its fault.

.. list-table::
   :header-rows: 1
   :widths: 56 44

   * - Condition
     - Result
   * - Bare translation with any of bits 63 to 48 set
     - ``EXC_FETCH_ACCESS``
   * - Not canonical for the satp mode
     - ``EXC_FETCH_PAGE``
   * - ITLB miss
     - TLB request, then the rows below on its response
   * - TLB response with an access fault
     - ``EXC_FETCH_ACCESS``
   * - TLB response with a page fault
     - ``EXC_FETCH_PAGE``
   * - X clear, a U page in S mode, or a page without U in U mode
     - ``EXC_FETCH_PAGE``

The ITLB holds 48 entries in flops with page levels 0 to 3 (4 KiB to
512 GiB), ASID and G bits, and the X and U bits of the leaf. A lookup
compares the entries in one cycle and reads and checks the hitting entry in
the next. If an install overwrites the hitting entry at the edge between
the two, the lookup counts as a miss. Port 0 translates the first page.
Port 1 translates the second page of a page-crossing block. The prefetcher
uses it in a cycle in which the probe is forced, or F2 holds a block that
waits on a translation or a fill and neither predecode nor an override
flushes, or the offered request does not start in the last half line of
its page. No F1 lookup is made in the first two cases (see Array
arbitration), so an F1 lookup of a page-crossing block always has port 1.
Only the miss port fills the ITLB, and only with a response without a
fault. The new entry replaces every overlapping entry that has its ASID,
or where either entry is global, and goes into the first invalid entry,
else into the entry named by a round-robin pointer that advances on each
such install.

The miss port sends one request at a time. The request for the first part
is sent before the one for the second. A response is not installed if an
SFENCE.VMA was accepted in the cycle in which the TLB port accepted its
request, while it was outstanding, or in its own cycle. Such a response
serves no block, because the SFENCE.VMA redirect flushed the block that
waited for it. A request that the port has not yet accepted when the
SFENCE.VMA is accepted is walked after it, so its response is installed
as usual.

An SFENCE.VMA is applied in the cycle its redirect is accepted, with the
operand rules of :doc:`interface`. The next block sees the result.

Fills
-----

The fill unit has ten buffers, and buffer ``n`` uses AXI ID ``n``. Each
buffer fetches one line as a single two-beat INCR burst with the fields
fixed by :doc:`interface`. The lower beat arrives first and the beats of
different buffers may interleave.

.. list-table:: Buffer states
   :header-rows: 1
   :widths: 14 86

   * - State
     - Meaning
   * - Free
     - Can be allocated.
   * - Request
     - Waits to send its burst address. Demand buffers go first, lowest ID
       first, then prefetch buffers, highest ID first. Once offered, the
       address is held until accepted.
   * - Wait
     - Burst outstanding.
   * - Full
     - Both beats arrived. Waiting parts copy the line. A good line
       requests the arrays for its install. An error or discarded line
       moves on without an install.
   * - Last
     - One cycle after the install. Waiting parts can still copy the line,
       new misses no longer merge. Freed in the next cycle.

A lookup that misses the tags but finds its line in a Full or Last buffer
takes the line from there, or its access fault when the line is an error,
and allocates nothing. Otherwise a demand miss merges into a buffer that
holds the same line unless that buffer is discarded or in Last, and takes
demand status there. Otherwise it takes the lowest free buffer. Two parts
that miss in one cycle take two buffers. A part that finds no buffer is
read again until one is free.

A SLVERR or DECERR on either beat marks the line as an error. It is never
installed, and every part that waits on it gets ``EXC_FETCH_ACCESS``. A
prefetch line with an error is not installed.

A FENCE.I marks every buffer that is not free as discarded. A discarded
buffer takes no merges, installs nothing and is freed after its last beat,
so a new miss to the same line takes a new buffer and ID.

Array arbitration
-----------------

The tag read port, the tag write port and each data bank serve at most
one request per cycle. Requests take them in this order:

#. A fill install that has waited 4 cycles, except in the cycle after a
   flush and in an urgent replay cycle. It writes every half line that it
   has left. No lookup is made and ``fetch_req_ready`` is low in that
   cycle.
#. A prefetch probe that has waited 8 cycles, with the same exceptions and
   not in the cycle of a forced install. No lookup is made and
   ``fetch_req_ready`` is low in that cycle.
#. An F2 replay lookup.
#. The F1 lookup of an offered request, unless F2 holds a block that waits
   on a translation or a fill and neither predecode nor an override
   flushes. ``fetch_req_ready`` is low when an offered request gets no F1
   lookup.
#. A fill install, in each data bank that the lookup does not read.
#. A prefetch probe, when the lookup does not read the tags.

The F1 lookup is made for an offered request before it is known whether
F2 frees up in the same cycle, so that the array enables do not wait for
the tag compare. A read whose request is not taken is simply lost, and the
rows that it read are held as after any other read.

Lookups and installs are granted without regard to a back-end redirect in
the cycle in which it is accepted. The grants see the flush of predecode
or an override (``flush_internal``), which can free F2 for an offered
request in its own cycle. A back-end flush drops both the offered request
and the F2 block, and its first block is offered in the next cycle, so a
replay or a lookup in its cycle is simply lost. A probe is never made in a
flush cycle, because the flush empties the queue that holds its line.
Under a back-end flush alone, a probe that has waited 8 cycles still takes
the cycle from fetch, but reads nothing.

The fill unit requests one install at a time, and it chooses both the
buffer and the way in the cycle before the request. The buffer is the
lowest Full buffer that is not discarded and holds no error, and the way
follows from the valid bits and pseudo-LRU tree of that buffer's set in
the same cycle. The buffer keeps the request until its last half line,
even when a lower buffer becomes Full in the meantime, and loses it only
when a FENCE.I discards it. The next request follows in the cycle after
the last half line of the one before, unless both lines lie in one set, in
which case one cycle passes between them so that the way is chosen from
valid bits that show the earlier install.

An install writes the two half lines of its line into their banks in one
cycle when both banks are free, and otherwise one half line in each of two
cycles, bank by bank as each comes free. The tag is written and the way's
valid bit is cleared with the first half line. The valid bit is set and
the pseudo-LRU tree is updated with the second. In between, the way holds
no valid line and a lookup finds the line in its Full fill buffer, which
moves to Last after the second half line. The wait of an install counts
from its request to its last half line, so a forced install writes only
what is left. A lookup that reads a tag row in the cycle in which an
install writes it sees the old row, misses the new line and finds it in
its fill buffer.

A probe reads the tag rows of its line and the next, and compares its
line in the next cycle with a compare and a sample of the valid bits of
its own. It can therefore share a cycle with a lookup that reads only
data or nothing, and with an install. A probe is not made while the
install that the fill unit requests lies in the probe's set. A probe in
the cycle of that install's last half line would read the old tag row
and compare it after the fill buffer has left Full, and it would fetch
the line a second time.

Neither an install nor a probe ever takes the cycle after a flush, which
is the F1 cycle of the first block after a redirect. An urgent replay is
the F2 replay in the cycle after a part takes its translation from the miss
port, or in the first F2 cycle of a block whose translation counted as a
response in its F1 cycle. A forced install or probe waits one more cycle for it, so a TLB miss keeps
its cost of ``r+2``. Urgent replays are never in consecutive cycles, which
bounds that wait.

Prefetch
--------

The prefetcher keeps a queue of four lines. It takes ``prefetch_req``
while it holds fewer than two, and queues the block's first line and, for
a block with a second part, its second line. When fetch accepts in F1 the
first block after reset, a redirect or an override (``restart`` set) in a
cycle without a flush, the three lines that follow the block's last line
are queued in that cycle too, so the lines ahead of a new target are
fetched before the FTQ has predicted their blocks. They come after the
lines of the same cycle's ``prefetch_req``. The lines of a cycle are
queued in this order into the entries that were free at the start of the
cycle, and the rest are dropped. A line is not queued when it equals one
of the three lines queued last before the cycle, or an earlier line of the
same cycle, even one that was not queued itself. A flush empties the queue
and clears the three lines queued last, which drops every line offered in
its cycle as well. The oldest line, when it is a line of
``prefetch_req``, is dropped once demand fetch accepts its block or a
later one, because the demand lookup covers it. A line behind it is
checked only when it becomes the oldest, and the lines of a restart stay
until they are probed. The oldest line is
probed only while more than two buffers are free, which keeps two for
demand misses, and while more than three are free in the cycle after a
probe, which keeps room for the miss of that probe too.

A probe looks up the line's page on ITLB port 1 and reads the tags. In
the next cycle the translation completes. A probe that misses the ITLB,
or faults, is dropped there without a TLB request. Otherwise the tags are
compared, and a miss that no live buffer holds takes the highest free
buffer as a prefetch, again only while more than two are free. Demand
misses take the lowest free buffers, so a prefetch miss is taken in the
same cycle as they are. A prefetch miss of a line that a demand part
requests in the same cycle is dropped, because the demand request covers
it. Waiting prefetches send their addresses from the highest ID down (see
Fills). This is the order in which they were taken, unless a higher buffer
was freed between two of them.

Response
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``parcels``
     - The 16 parcels from the block start. All zero when the first part
       faults. From ``split`` on, zero when the second part faults.
   * - ``split``
     - ``16 - start[4:1]`` when the block has a second part, else 16.
   * - ``fault_lo``, ``fault_hi``
     - Fault of each part. ``fault_hi`` is clear when the first part
       faults, because no byte of the second part is then used.
   * - ``page_cross``
     - The second part lies in the next page (set 63 of the first page).
   * - ``ppn_lo``
     - Physical page of the first part, zero when it faults.
   * - ``parcels_valid``
     - The parcel and fault fields are present. Clear only for a block
       offered early on a micro-op cache hit, whose ``parcels``,
       ``fault_lo`` and ``fault_hi`` are then zero.
   * - ``uc``
     - The block's micro-op cache lookup, described under Micro-op cache.

When the first part faults, the block is offered without waiting for the
second part. ``resp_o`` is stable while valid and not taken, unless a
flush drops the block.

Micro-op cache
--------------

The micro-op cache holds decoded blocks, so that a block that hits skips
predecode, alignment and decode. It has 512 lines of eight micro-ops in 64
sets of 8 ways. A block of up to eight micro-ops takes one line, and a
block of nine to sixteen takes two lines of the same set, which are read
together. Each line is one row of its way's RAM and holds the line's tag,
its micro-ops in the stored form ``uc_uop_t``, and the block's predecode
information and carried parcel.

.. list-table:: Arrays
   :header-rows: 1
   :widths: 22 26 52

   * - Array
     - Size
     - Organization
   * - Lines
     - 8 ways x 64 x 1,280
     - One single-port RAM per way through ``dif_ram_1rw``, which maps
       each to five 64x256 macros. A row holds one ``uc_line_t`` (1,236
       bits), and the rest is zero.
   * - Valid bits
     - 64 x 8 flops
     - Cleared in one cycle by reset, FENCE.I and SFENCE.VMA
   * - Signatures
     - 64 x 8 x 8 flops
     - Hash of each line's tag, read by a fill
   * - Replacement pointers
     - 64 x 3 flops
     - One per set

The set of a block is ``start[10:5]``. The tag of a line holds the rest of
the block start (``start[47:11]`` and ``start[4:1]``), the carry-in flag
of the block, the line number (``second`` is set on the second line), the
44-bit physical page of the block, the end offset through which the block
was decoded and the block's micro-op count. Both lines of a block carry
the same tag apart from ``second``.

Tags sit in the RAM rows with the micro-ops because a hit needs both in
F2, and a single read of one row per way gives both. The tags of one way
would also take 6,144 bits, more than the 4,096 bits that the RAM wrapper
keeps in flops. A fill cannot read the tags of its set, because lookups
hold the RAMs in most cycles, so the signatures are kept in flops.

Lookup
~~~~~~

A block is looked up in the cycle of its F1 lookup, also when that lookup
finds every row held and reads no instruction cache array, unless a fill
writes the micro-op cache in that cycle (see Fills). The RAMs of all eight
ways are read at the block's set and the valid bits of the set are
sampled. A replay in F2 does not look up again.

In its first F2 cycle the block hits when all of these hold:

* its lookup was made,
* its first page has a physical page without a fault (see below),
* a valid way of the set holds a first line whose tag matches the block
  start and whose physical page equals that of the block,
* when that line's count is above 8, a valid way of the set holds a second
  line with the same tag and physical page,
* when the block is the first after reset or after a flush with ``all``
  set, the line's carry-in flag is clear.

When fetch translates, the physical page of the block is the ITLB result
for its first page, which must hit with no translation installed during
the block's F1 cycle. In M mode, or with a satp mode other than Sv39 or
Sv48, the physical page is ``start[47:12]`` zero-extended to 44 bits and
no ITLB entry is needed, so such blocks hit like any other. This is also
the ``ppn_lo`` that delivery puts in the block's fill. A block that
crosses a page never hits, because no line is written for one. The
lookup result is taken in the first F2 cycle and kept unchanged
while the block stays in F2.

A block is offered when every part is final, as on a miss. A block that
hits and is the first after reset or after a flush with ``all`` set is
also offered in its first F2 cycle while a part still waits on the
instruction cache. It then has ``parcels_valid`` clear and keeps that form
until it is taken or dropped. The parts' fills go on and install their
lines as usual.

A hit is withdrawn when a byte that it covers faults, so that delivery
decodes the fault as on a miss. This applies to a block offered with
``parcels_valid`` set whose ``fault_lo`` is set, or whose ``fault_hi`` is
set and whose hit has an ``end_offset`` of ``split`` or more. Every field
of ``uc`` apart from ``no_fill`` is then zero. A refill that returns an
error after its line was decoded into the micro-op cache therefore gives
an access-fault micro-op. A hit offered early is not withdrawn, because
its bytes are not known when it is offered, and delivery uses its lines.

A hit is offered on ``resp_o`` with these fields of ``uc``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``hit``
     - The block hit, and the hit was not withdrawn.
   * - ``no_fill``
     - Delivery must not fill the micro-op cache from this block. Set when
       the block's lookup was lost to a fill write, or the block crosses a
       page. Valid with or without ``hit``.
   * - ``carry_in``
     - Carry-in flag of the lines.
   * - ``end_offset``
     - End offset through which the lines were decoded.
   * - ``covered``
     - Bit ``e`` is set when a final end offset of ``e`` is covered (see
       Use of a hit).
   * - ``count``
     - Number of micro-ops, 0 to 16.
   * - ``uops``
     - Micro-ops in order, entries from ``count`` on are zero.
   * - ``pd_info``
     - Predecode information of the block up to ``end_offset``, as
       delivery built it when it decoded the block.
   * - ``carry_out``
     - First parcel of a 32-bit instruction that starts at ``end_offset``,
       when there is one.

Every other field of ``uc`` is zero when ``hit`` is clear.

Use of a hit
~~~~~~~~~~~~

Delivery uses a hit once the block's prediction is final, with end offset
``E``. The hit is used when the block's own carry-in equals ``carry_in``
and ``covered[E]`` is set. ``covered[e]`` is set when ``e`` equals
``end_offset``, or when ``e`` is smaller and an instruction of the block
ends at parcel ``e`` (``pd_info.inst_end[e]``). A used hit gives the
micro-ops whose ``offset`` is at most ``E``, and a carry-out of
``carry_out`` when ``E`` equals ``end_offset`` and the block is final not
taken.

A hit that is not used goes through predecode and decode from its parcels
like a miss. Delivery also declines a hit whose final prediction needs a
predecode correction, with two exceptions. A hit with ``parcels_valid``
clear is always used, and its carry-in matches by construction. A hit of
the first block that delivery takes after reset or after a flush with
``all`` set is used when its carry-in matches and the corrected end is
covered. Delivery issues the micro-ops of both and corrects the block from
its lines by a predecode redirect (see :doc:`deliver`, Early hits).

Fills
~~~~~

Delivery offers a decoded block on ``uc_fill`` with these fields. The
rules in the table are checked by assertions.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``start``, ``carry_in``, ``ppn``
     - Block start, whether the block took a carried parcel, and
       ``ppn_lo`` of its response.
   * - ``end_offset``
     - Final end offset of the block as decoded.
   * - ``count``, ``uops``
     - Micro-ops in order, 0 to 16 of them, with rising ``offset`` of at
       most ``end_offset``. Entries from ``count`` on are ignored.
   * - ``pd_info``
     - Predecode information of the block, with no ``inst_end`` bit past
       ``end_offset``.
   * - ``carry_out``
     - Valid with the first parcel of a 32-bit instruction that starts at
       ``end_offset``, whatever the direction of the block. No
       instruction then ends at ``end_offset``.

It never offers a block
that has ``no_fill`` set, a block whose hit was used, a block that holds
a page-fault or access-fault micro-op, or a carry-in block that starts on
a page boundary. ``dif_uop_cache_fill`` itself ignores a fill for a block
that crosses a page or for a carry-in block that starts on a page
boundary.

The fill port is always ready and has a one-entry buffer, which takes a
new fill in the cycle its fill writes, so it passes one fill every two
cycles.

#. A fill offered in cycle ``c`` enters the buffer at the end of ``c``
   when the buffer is empty or is written in ``c``, unless ``c`` follows
   the cycle in which a FENCE.I or SFENCE.VMA was accepted. Otherwise it
   is dropped.
#. The ways of a buffered fill are chosen in the cycle after it enters.
   It writes the arrays in the first cycle after that in which it is not
   held, so a fill offered in ``c`` writes in ``c+2`` at the earliest. A
   fill is held from the cycle after a flush through the cycle in which
   fetch next accepts a block in F1 with no flush in that cycle. The
   first block after a redirect therefore makes its lookup even when P1
   or F2 delays it. The choice is kept while the fill waits, and it stays
   exact because only the fill itself or a fence changes the set before
   the write.
#. A block read for F1 in the cycle of a fill write makes no lookup. It
   misses with ``no_fill`` set.

A write first clears the valid bit of every line of the set whose
signature equals the fill's. It then writes the first line (micro-ops 0
to 7) and, when the count is above 8, the second line (micro-ops 8 to 15)
into the chosen ways, and sets their valid bits and signatures. A block
start therefore never has two copies in a set, whatever its carry-in
flag, end offset or physical page, and every valid line with a given tag
comes from the same fill. A block that is decoded again on another page
replaces its copy from the old page.

The ways are chosen in the order ``P``, ``P+1``, up to ``P+7`` (modulo 8),
where ``P`` is the set's pointer. The first line takes the first way in
that order that is invalid after the clear, or ``P`` if there is none. The
second line takes the first invalid way in that order other than the
first line's, or else the first way in that order other than the first
line's. The pointer then advances by the number of lines written.

The signature is the XOR of the six bytes of the 48-bit value
``{7'b0, tag}``, where ``tag`` is ``{start[47:11], start[4:1]}``. The
physical page is left out so that a set never holds two first lines or
two second lines with one tag. A lookup can then select its lines by the
tag alone, and the page compare, which meets the ITLB result late in F2,
only decides the hit.

Fences and reset
~~~~~~~~~~~~~~~~

A FENCE.I or SFENCE.VMA accepted in cycle ``t`` clears every valid bit at
the end of ``t+1``. A fill still buffered at the end of ``t+1`` and a fill
offered in ``t+1`` are dropped, and a fill written in ``t`` or ``t+1`` is
lost with the clear. Lookups made in ``t`` and ``t+1`` find no valid
line. The clear waits one cycle to keep the redirect's cause off the 512
valid bits in its own cycle. Because ``t+1`` is the cycle after a flush,
no fill writes in it inside ``dif_fetch``, so the buffered fill and a fill
offered in ``t`` are dropped there. The blocks looked up before ``t`` are
dropped by the flush of the same redirect, so no block sees a line of the
old contents after it. A fill of a block that delivery decoded before
``t`` cannot arrive after ``t+1``, because the flush drops that block in
delivery as well.

Reset clears the valid bits, empties the fill buffer and sets the
pointers to 0. No fill is taken while ``rst_ni`` is low, and a fill
offered in the first cycle after it is taken as in any other cycle. It is
held as after a flush until fetch accepts its first block. The
RAM rows and the signatures are not reset, and they are only used
together with a set valid bit.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Pulse
   * - ``icache_access``
     - A block accepted in F1 and kept.
   * - ``icache_miss``
     - The first cycle in which a block's part takes or joins a fill
       buffer.
   * - ``itlb_access``
     - A kept block accepted while translation is on.
   * - ``itlb_miss``
     - Such a block missed the ITLB for one of its pages, counted in its
       first F2 cycle.
   * - ``fill_issued``
     - A demand buffer's burst address was accepted.
   * - ``prefetch_issued``
     - A prefetch buffer's burst address was accepted.
   * - ``uop_cache_access``
     - A block accepted in F1 and kept, whose lookup was made.
   * - ``uop_cache_hit``
     - A block's compare hit in its first F2 cycle, and no flush dropped it
       in that cycle. Hits withdrawn later are counted.

Each event is registered, so it pulses one cycle after its cause. Every
other bit of ``events_o`` is zero.

``uop_cache_hit`` counts tag hits, which is what you need to judge the
arrays and the fills. The hit rate of delivered blocks is counted at
commit by the FTQ (``uop_cache_committed`` over ``block_committed``, see
:doc:`interface`, Micro-op cache hit rate), because only there is a block
known to be on the correct path and counted exactly once.

For the testbench, ``dif_fetch`` also gives ``uc_fill_go_o``, the
micro-op cache's ``fill_go_o``, which the top level puts into the trace as
``uc_fill_go``.

Reset
-----

While ``rst_ni`` is low, every buffer is free, the ITLB, the instruction
cache and the micro-op cache hold no valid entry, and ``resp_valid``, ``axi_ar_valid_o`` and ``tlb_req_valid_o``
are low. ``axi_r_ready_o`` follows ``rst_ni``, so it is high in every cycle
out of reset. The fetch and prefetch ready signals are not forced low in
reset, which is safe because the prediction side offers nothing while it is
reset.

Limits
------

The fill buffers hold 5,120 data bits in flops, above the 4,096-bit
threshold for RAM macros. They are kept in flops because each buffer is
written by beat and read by three ports (two waiting parts and the
install) in the same cycle.

The tags of a bank share one array of 32 rows of 352 bits (11,264 bits),
above the wrapper's threshold, so they sit in fakeregfile macros rather
than in about 22,500 flops. The shared row depends on the bit mask of
``dif_ram_1r1w``. The single-port fakeram macros have no write mask, and in
them every install would need a read of the row first. The held tag rows
take 704 flops, because probes use the same read port and would change
what the macros show. The demand compare starts at the macro outputs and
the wrapper's hold multiplexer, followed by a multiplexer between them and
the held rows whose select is a register. The offered block's set and
``start[5:1]`` and those of the F2 block are compared with the held rows,
which are registers, side by side, and the replay grant selects one result
for the array enables.

The micro-op cache's F2 path runs from the way RAMs through the tag
compare, the way select and the covered mask, and the hit bit then waits
for the faults of the block's parts. The page compare runs beside the way
select and gates the hit record at its end. In a synthesis of
``dif_fetch`` alone with the project's constraints, by ideal clocks before
buffering, it reaches the hit bit of ``resp_o`` at 1.71 ns and, through
``resp_valid_o``, ``fetch_req_ready_o`` at 1.66 ns, within the 2.60 ns
clock. The 40 macros of its lines are 64x256 fakeram macros,
one row of five per way. A fill chooses its ways in a cycle of its own and
keeps the choice in flops, so the RAM controls of the write come from
flops. In a synthesis of ``dif_uop_cache`` alone that choice misses the
clock by 100 ps by ideal clocks, on the unbuffered fan-out of the set
index into the set's valid bits and signatures, and meets it by the
layout estimate.

A forced install or probe costs demand fetch one cycle. An install is
forced only when lookups keep a bank that it still has to write busy for
4 cycles after its request, and a probe only when lookups read the tags
in 8 cycles in a row.
