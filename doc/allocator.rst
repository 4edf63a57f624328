Node allocator
==============

The allocator hands out blocks of the 20 node banks and of the result memory, and takes them back. Each memory has its own buddy allocator. A bank is counted in 64-bit units (32,768 per bank) and the result memory in pairs of entries (196,608 pairs), so the smallest result block holds both links of a free block. A request takes the smallest power-of-two block that holds it and gives the unused tail back, so an array costs its exact size. Deferred frees wait in the reclamation queue until every lookup that could still read them has left the pipeline.

We run one operation at a time through a single sequencer. An allocation is answered as soon as its block is known, and the unused tail is queued as a range that goes on the free lists in the background, block by block, the same way as a free. Allocations go ahead of this background work, so a burst of allocations is not held up by the tails of the ones before it. A free that is merging steps aside for an allocation between merge steps and resumes afterwards, so an allocation never waits for a whole merge chain.

Every memory also holds a few ready blocks of the common orders, taken off the free lists in the background. An allocation that one of them can serve is answered without a bus access. Each memory keeps a reserve for deletes and next-hop changes, so the host can always free space in a full table.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``alloc_valid_i``, ``alloc_ready_o``, ``alloc_req_i``
     - in/out
     - Allocation request (``alloc_req_t``). Ready only while the sequencer is between operations or merge steps, a range slot is free, and the sweep is done.
   * - ``alloc_rsp_valid_o``, ``alloc_rsp_o``
     - out
     - One answer per request, in order, with no backpressure (``alloc_rsp_t``)
   * - ``free_valid_i``, ``free_ready_o``, ``free_req_i``
     - in/out
     - Free request (``free_req_t``), taken by the reclamation queue
   * - ``bus_req_valid_o``, ``bus_req_ready_i``, ``bus_req_o``
     - out/in
     - Update access bus request, source ``UpdSrcAlloc``, held until taken
   * - ``bus_rsp_valid_i``, ``bus_rsp_i``
     - in
     - Bus answer in the cycle after the request was taken. Answers with another source are ignored.
   * - ``sweep_done_o``
     - out
     - Free lists and head bits are valid. Rises 3,329 cycles after reset, provided the bus has taken the 26 writes of the starting free heads by then.
   * - ``idle_o``
     - out
     - No operation in progress, no range or parked block waiting, no ready block due for a refill, and the reclamation queue empty
   * - ``bank_free_units_o[b]``
     - out
     - Free units of bank b, 0 to 32,768. Ready blocks are not counted. The counts follow the free lists one cycle late.
   * - ``result_free_entries_o``
     - out
     - Free result entries, always even

Answers
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``ok``
     - Set when a block was taken. Clear for a size of zero, a bank size above 32,768 units, a root table request, an empty stage range, when no candidate memory holds a large enough block, or when a request with ``reserve_ok`` clear would cut into the reserve of every candidate. A clear answer changes nothing.
   * - ``stage``
     - The chosen bank, zero for the result memory
   * - ``addr``
     - First unit in the bank, or first entry in the result memory (always even)

Free-block format
-----------------

A free block keeps its links in its first unit or pair. Links are block addresses: unit addresses in a bank and pair indices in the result memory.

.. list-table::
   :header-rows: 1

   * - Memory
     - Struct
     - Bits
   * - Bank
     - ``bank_free_head_t``
     - [63:36] spare, [35:32] order, [31] prev valid, [30:16] prev, [15] next valid, [14:0] next
   * - Result memory
     - ``result_free_head_t``
     - [39:36] order, [35:18] prev, [17:0] next. The value ``ResultNullPair`` (all ones) stands for no link. Entry 2p holds bits [19:0] of pair p and entry 2p+1 holds bits [39:20].

A free list runs from its head through ``next``. The head has no ``prev``, and every other block's ``prev`` names the block before it. The head of each list, per memory and per order 0 to 15, sits in flops with a valid bit.

A side RAM holds one free-head bit per unit and per result pair. A bit is set exactly when a free block starts there. It is built from two ``pys_lpm_ram_sp`` halves of 3,328 rows by 128 bits that together form one 256-bit row.

.. list-table::
   :header-rows: 1

   * - Memory
     - Row
     - Bit
   * - Bank b, unit u
     - 128 b + u[14:8]
     - u[7:0]
   * - Result pair p
     - 2,560 + p[17:8]
     - p[7:0]

Allocation
----------

The size is taken in units, or in entries rounded up to pairs, and the order is the smallest k with 2^k at least the size. A bank is a candidate when it lies in ``stage_lo`` to ``stage_hi``, has a free or ready block of order k or more, and, for a request with ``reserve_ok`` clear, would keep its reserve. The free counts used by the policies leave out ready blocks.

- ``PLACE_EARLY`` takes the earliest candidate with at least 4,096 free units. When no candidate has that headroom it takes the candidate with the most free units.
- ``PLACE_EMPTY`` takes the candidate with the most free units.
- Ties go to the lower stage.

The bank choice takes five cycles. The candidates meet in a tree of pairwise comparisons, two levels per cycle, so no path holds more than two 16-bit compares. In the chosen memory, the block is the smallest ready block of order k or more, which is answered in the next cycle. When there is none, it is the head of the smallest non-empty list of order k or more. The allocator reads that head, answers, and then unlinks it.

The answer comes as soon as the head's links have been read, because everything after it touches only free space. The tail beyond the request, from the block start plus the size to the end of the block, goes into the range queue. The range queue has four slots and also holds the free in progress. The sequencer works on the oldest range between allocations, cutting it into blocks as described under Free, so the tail ends up as one aligned block for every set bit of 2^j minus the size, where j is the block order. An allocation is taken only while a slot is free.

Until a tail has been worked off, its units are neither free nor allocated. An allocation in that time sees less free space and can be refused although the memory would hold it. A refused request is therefore final only when it was made while ``idle_o`` was high, and a caller that retries must wait for ``idle_o`` first.

Ready blocks
------------

Every memory holds one ready block of each of orders 0, 2 and 4. In a bank these fit an IPv4 leaf (1 unit), a list node or IPv6 leaf (4 units) and a bitmap node (16 units). In the result memory they are arrays of 2, 8 and 32 entries. That is 63 slots of a valid bit and an 18-bit block address, 1,197 flops, and it keeps 21 units of every bank and 42 result entries off the free lists.

- A ready block is allocated as far as the lists and the head bits are concerned. It counts as held, never as free.
- An allocation takes the smallest ready block of its order or more in the chosen memory. The part beyond the request goes to the range queue as a tail.
- An empty slot is refilled by the sequencer when nothing else is waiting, through the same pop and unlink as an allocation. A slot is refilled only while its memory has at least 64 free units or pairs, and only when the refill keeps the reserve (below).
- The refill choice is registered one cycle before it is used, so it is checked again against the lists before the pop.

A memory that is nearly full must not refuse a request because of its ready blocks. The rule is this:

- When the bank choice finds no candidate for a legal request, and any candidate memory holds ready blocks, all of those blocks go back to the free lists. They are freed and merged like any other block, one after another, and the request is placed once more. Only that second answer can refuse.
- No other allocation is taken while this runs, and a free that was parked stays parked.

A giveback costs up to 60 frees with their merges (99 to 419 cycles in the unit testbench). It happens only when memory is short.

Reserve
-------

The largest single allocation that a delete can need is a bitmap quarter array of 63 bitmap nodes in a bank (1,008 units, so a block of order 10, 1,024 units) and a result array of 254 entries in the result memory (127 pairs, so a block of order 7, 128 pairs). The reserve of a memory is one free block of that order or more.

A request with ``reserve_ok`` clear is not served by a memory when all of these hold:

- no ready block of its order or more is held there;
- no free list of its order or more, and below the reserve order, is non-empty;
- after the request, no free block of the reserve order or more would be left. The request uses its size rounded up to the reserve order, and the rest of the popped block comes back in blocks of the reserve order or more.

To decide this in the bank choice, each memory counts the free units that sit in blocks of its reserve order or more. A request is allowed when that count is at least the reserve block plus its own size rounded up to the reserve order. A refill needs twice the reserve block for the same reason. Requests with ``reserve_ok`` set ignore the reserve.

When a memory has no free block of the reserve order left, normal requests are not limited, because there is nothing left to keep. The reserve holds one block per memory, so it covers one large allocation of a delete in each memory, not several. The counters are 21 of 19 bits, 399 flops.

Free
----

A free names a range that was allocated, or a slice of one. It leaves the reclamation queue only when the range queue is empty, no block is parked and no refill is due, and takes a slot there. For the result memory the address must be even, and a size in entries covers that many entries rounded up to pairs. The range is cut into the largest aligned power-of-two blocks that fit, from the low end. Each block is then merged upward:

1. At order 15 the block is pushed as it is.
2. The head bit of the buddy (the block address with bit k inverted) is read. When it is clear the block is pushed.
3. Otherwise the buddy's head is read. The buddy is merged only when its stored order equals k. A set head bit with another order is a smaller free block inside a buddy that is partly live, so the block is pushed.
4. On a merge the buddy is unlinked, its head bit cleared, and the merged block goes back to step 1 with order k+1.

Take units 0 to 1 as A, 2 as B and 3 as C. Once B and then A are freed, the head bit at 2 is set but the order stored there is 0. A is not merged, and C stays live.

A push reads the old head of its list, writes its ``prev``, writes the new block and sets its head bit. An unlink reads and rewrites the blocks before and after, or moves the list head when there is none before, and clears the head bit. A merge step takes at most five bus accesses and three accesses to the head-bit RAM.

Reclamation queue
-----------------

.. list-table::
   :header-rows: 1

   * - Free
     - Path
   * - Deferred
     - A queue of 32 entries. An entry leaves no earlier than 47 cycles after it was taken, so it is freed at least ``LookupLatency`` (46) cycles after it was queued. Entries leave in order.
   * - Immediate
     - A single slot that goes ahead of the queue. It is used for blocks that were never published.

``free_ready_o`` is low when a deferred free meets a full queue or an immediate free meets a full slot, and low in reset and in the cycle after it. A free is never dropped. A free with a size of zero or for the root table is taken and ignored.

Ordering
--------

- When an allocation and a free are both offered, the allocation is served first. After it comes, in order, a parked block, the oldest range, a refill and then a new free.
- A block in progress is set aside for an allocation before each merge step and before its push. Its address, order and next step are kept in a parking register, and it resumes once the allocation has been unlinked, ahead of any other range. One block at most is parked, and it counts as held.
- An unlink or a push is never interrupted, because the free lists are inconsistent until it ends. An allocation offered during a merge step therefore waits for the rest of that step, at most 23 cycles with an always-ready bus. A refill is not interrupted either, and its pop and unlink take less than a merge step.
- An allocation still needs a free range slot. When allocations arrive faster than their tails can be worked off, the slots fill and an allocation waits for the oldest range to finish, so the bound above holds only while a slot is free.
- An allocation made within 46 cycles of a deferred free never gets the freed range.
- Freeing a range that is not allocated, or freeing it twice, is not allowed. An assertion fires when a head bit that is already set would be set again.

Reset
-----

Reset empties the reclamation queue and the range queue, and puts the list heads into the starting state: one free block of order 15 at unit 0 of every bank, and six blocks of order 15 pairs in the result memory linked in address order. The sweep then writes every head-bit row in 3,328 cycles, setting only the bits of those starting blocks. Meanwhile the 26 starting heads are written on the bus. ``sweep_done_o`` rises when both are done, which takes 3,329 cycles with a bus that always grants. The ready slots start empty and are filled after the sweep, so ``idle_o`` rises later than ``sweep_done_o``. Nothing depends on other RAM contents, because a head is only read after its head bit has been seen set, or through a list link.

Latency
-------

We measured these with ``make -C dv/unit/alloc run`` (seeds 1 to 3), counting from the request handshake unless noted. The bus granted every request unless noted. The right column gives the same cases before frees stepped aside and before ready blocks were kept.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Before
   * - Allocation from a ready block, request to answer
     - 6
     - none
   * - Allocation from the free lists, request to answer
     - 9, or 5 for a refused request
     - 9, or 5
   * - Allocation refused at first, then placed again after a giveback
     - 99 to 419, 222 on average
     - none
   * - Allocation, request to idle
     - 6 to 776, 46 on average
     - 6 to 247, 45 on average
   * - Second, third and fourth of four back-to-back allocations, valid to answer
     - 13, 20 and 27
     - 25, 41 and 57
   * - Immediate free, request to idle
     - 15 to 602, 99 on average
     - 15 to 558, 88 on average
   * - Deferred free, request to idle
     - 61 to 691, 134 on average
     - 64 to 604, 135 on average
   * - Allocation offered at any point of a merge chain of at least twelve steps, valid to answer
     - 6 to 23, 11 on average, checked against 32
     - 9 to 214, 65 on average, on a chain of fifteen steps
   * - Allocation with the bus ready in 60 percent of cycles and overlapping frees, request to answer
     - 6 to 17, 7.5 on average
     - 9 to 16, 9.7 on average
   * - The same, counted from the first cycle its valid is high
     - 35 to 37 on average, 473 at worst
     - 50 to 52 on average, 415 at worst

The overlapping traffic offers more operations than one sequencer can serve. Its allocations arrive about every 15 cycles and its frees about every 20, against about 45 cycles of work each, so its worst wait is set by full range slots rather than by merges. The request to idle time grew because an allocation is now followed by the refill of the slot it used.

Limits
------

- An allocation waits for the oldest range to finish when all four range slots are taken.
- A giveback returns every ready block of the candidate memories, even those that cannot help the request.
- The reserve is one block per memory. A delete that needs two large arrays in the same memory can still fail when memory is full.

Verification
------------

The unit testbench (``dv/unit/alloc``) drives the allocator from C++ with memory models on the bus that start from random contents. Its reference model keeps the owner of every unit and pair and the number of free units in every aligned block. Because free buddies are always merged, the free blocks are exactly the fully free aligned blocks whose parent is not fully free. The testbench reads the ready blocks through the backdoor, checks that each lies on units the model holds free, and takes them out of the model's free space. From that, the placement rules, the giveback rule and the reserve rule, the model predicts the answer, the bank, and the ready block or block order of every allocation made while nothing else is in flight.

After every operation, the testbench audits every free list through the memory models (order, both links, head bit) against the model's free blocks, reads every head-bit row, and checks the free counts on the ports and the backdoor. Ready blocks must show as held, and allocated, free and ready units must add up to the memory. It also checks that the bus never writes a live unit, a ready block, or a unit less than 46 cycles after its deferred free. The tests are:

- reset and sweep, and a reset in the middle of traffic with an allocation offered in the first cycle after reset;
- the A, B, C sequence above, on a block of four wherever it was placed;
- placement under both policies, with headroom, ties and candidates without a large enough block;
- exhaustion of a bank and of the result memory, with refused requests that change nothing, where the last block needs ``reserve_ok``;
- a deferred free that is not reused before 46 cycles, and a queue driven full;
- four allocations back to back, answered while the earlier tails wait;
- an allocation offered at 127 points of a free that merges from order 0 through at least order 12, answered within 32 cycles each time;
- every ready block held once idle, six requests answered from them within 8 cycles, and each used slot refilled with another block;
- a fresh bank filled until its only free space is the aligned 32 units around its three ready blocks, where a 32-unit request must be answered at that address;
- a bank and the result memory filled by requests without ``reserve_ok`` until they are refused, with one block of the reserve order left, followed by a 63-node bitmap array and a 254-entry result array with ``reserve_ok``;
- random allocations, with and without ``reserve_ok``, and frees of whole blocks and slices, in sequence and overlapping, with bus backpressure.

``make -C dv/unit/alloc run`` builds it with assertions on and random initial state and runs seeds 1 to 3. Seeds 1 to 12 pass.

Testbench backdoor
------------------

With ``PYS_LPM_BACKDOOR`` defined, the allocator registers its scope as kind ``alloc`` and exports these functions. Memory 0 to 19 is a bank and 20 the result memory.

.. list-table::
   :header-rows: 1

   * - Function
     - Returns
   * - ``pys_lpm_alloc_free_units(memory, units)``
     - Free units, or free entries for the result memory
   * - ``pys_lpm_alloc_head(memory, order, valid, addr)``
     - Head of one free list, in units or in pairs
   * - ``pys_lpm_alloc_held_units(memory, units)``
     - Units or entries that are neither free nor allocated, in the reclamation queue, the range queue, the block in progress or parked, and the ready blocks
   * - ``pys_lpm_alloc_ready_units(memory, units)``
     - The part of the held units that sits in ready blocks. It stays held while the allocator is idle.
   * - ``pys_lpm_alloc_ready(memory, slot, valid, addr, order)``
     - Ready block in slot 0 to 2, in units or in pairs
   * - ``pys_lpm_alloc_head_bit(memory, addr, value)``
     - Free-head bit of a unit or pair

The two head-bit RAMs register as kind ``ram`` (``u_hb_low`` and ``u_hb_high``, 3,328 by 128).
