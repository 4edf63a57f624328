Node allocator
==============

The allocator hands out blocks of the 20 node banks and of the result memory, and takes them back. Each memory has its own buddy allocator. A bank is counted in 64-bit units (32,768 per bank) and the result memory in pairs of entries (196,608 pairs), so the smallest result block holds both links of a free block. A request takes the smallest power-of-two block that holds it and gives the unused tail back, so an array holds only its exact size. The tail can only serve smaller requests (see Limits). Deferred frees wait in the reclamation queue until every lookup that could still read them has left the pipeline.

Every memory has its own list sequencer with its own free lists, head bits, range queue, ready blocks and update port, so the list work of different memories runs in the same cycles. A shared front end takes the engine's requests, chooses the memory and hands the request to that memory's sequencer. It also passes each free from the reclamation queue to the sequencer of its memory. A sequencer answers an allocation as soon as its block is known and puts the unused tail on its lists afterwards.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``pys_lpm_alloc``
     - Reclamation queue, front end, the 21 sequencers, status outputs and the testbench backdoor
   * - ``pys_lpm_alloc_front``
     - Request intake, bank choice, dispatch, the refusal path and the routing of frees
   * - ``pys_lpm_alloc_place``
     - Bank choice pipeline
   * - ``pys_lpm_alloc_seq``
     - List sequencer of one memory: allocation, refill, the merge decisions and the parked block
   * - ``pys_lpm_alloc_links``
     - List heads and head-bit RAM of one memory, and the link reads and writes, head-bit accesses, unlinks and pushes that the sequencer hands it
   * - ``pys_lpm_alloc_port``
     - Link words of one memory packed into update requests and read back from answers
   * - ``pys_lpm_alloc_counts``
     - Free unit counts of one memory, on its lists in all blocks, in blocks of order 6 or more and in blocks of the reserve order or more, and the count reported on the status outputs
   * - ``pys_lpm_alloc_resv``
     - Reservation of every bank and its spare
   * - ``pys_lpm_alloc_range``
     - Range queue of one memory
   * - ``pys_lpm_alloc_ready``
     - Ready blocks of one memory
   * - ``pys_lpm_alloc_head_bits``
     - Head-bit RAM of one memory and its sweep
   * - ``pys_lpm_reclaim``
     - Reclamation queue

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
     - Allocation request (``alloc_req_t``). Ready while no allocation is in progress and the sweep is done.
   * - ``alloc_rsp_valid_o``, ``alloc_rsp_o``
     - out
     - One answer per request, in order, with no backpressure (``alloc_rsp_t``)
   * - ``free_valid_i``, ``free_ready_o``, ``free_req_i``
     - in/out
     - Free request (``free_req_t``), taken by the reclamation queue
   * - ``mem_req_valid_o[m]``, ``mem_req_ready_i[m]``, ``mem_req_o[m]``
     - out/in
     - Update request of the sequencer of memory m (``upd_req_t``, source ``UpdSrcAlloc``), held until taken. Memory 0 to 19 is a bank and 20 the result memory. A write repeats its link word in every unit of the row, or in every lane pair of a result row, because the link path carries only the first copy.
   * - ``mem_rsp_valid_i[m]``, ``mem_rsp_i[m]``
     - in
     - Answer to the sequencer of memory m (``upd_rsp_t``)
   * - ``sweep_done_o``
     - out
     - Free lists and head bits are valid
   * - ``idle_o``
     - out
     - No allocation in progress, every sequencer quiet (no range waiting, no block in progress or parked, no ready block due for a refill, no access waiting for its answer) and the reclamation queue empty
   * - ``bank_free_units_o[b]``
     - out
     - Free units of bank b, 0 to 32,768, outside the ready blocks. Units in the range queue and in the block that the sequencer merges or has parked count as free, so an allocation cut from a list block lowers the count by its size alone and a merge leaves it unchanged. An allocation served from a ready block raises the count by the rest of that block, and the refill of the slot lowers it by the slot size. The count changes one cycle after the answer of an allocation and two cycles after the sequencer takes a free.
   * - ``result_free_entries_o``
     - out
     - Free result entries, counted in the same way, always even
   * - ``reclaim_level_o``
     - out
     - Deferred frees waiting in the reclamation queue, 0 to 32. A free that is not deferred is not counted.
   * - ``error_o``
     - out
     - Pulse for each internal error (see Internal errors)

Answers
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - ``ok``
     - Set when a block was taken. Clear for a size of zero, a bank size above 32,768 units, a root table request, an empty stage range, or under the no-memory rule below. A clear answer changes nothing.
   * - ``stage``
     - The chosen bank, zero for the result memory
   * - ``addr``
     - First unit in the bank, or first entry in the result memory (always even)
   * - ``admitted``
     - Set when the chosen bank admitted the request (Allocation, below). Set with ``ok`` for the result memory, which has no admission test. Clear whenever ``ok`` is clear.
   * - ``from_reserve``
     - Set when the block could be granted only because ``reserve_ok`` was set (see Reserve). Clear whenever ``ok`` is clear.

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

A free list runs from its head through ``next``. The head has no ``prev``, and every other block's ``prev`` names the block before it. The head of each list, per order 0 to 15, sits in flops with a valid bit in the sequencer of its memory.

Each sequencer keeps one free-head bit per unit or pair in its own RAM (``u_links.u_head_bits.u_ram``). A bit is set exactly when a free block starts there.

.. list-table::
   :header-rows: 1

   * - Memory
     - RAM
     - Row
     - Bit
   * - Bank, unit u
     - 2,048 x 16
     - u[14:4]
     - u[3:0]
   * - Result memory, pair p
     - 2,048 x 96
     - p[10:0]
     - p[17:11]

Allocation
----------

The size is taken in units, or in entries rounded up to pairs, and the order is the smallest k with 2^k at least the size. A bank fits a request when it lies in ``stage_lo`` to ``stage_hi``, has a free or ready block of order k or more, and, for a request with ``reserve_ok`` clear, would keep its reserve. It admits the request when it fits and, unless the request is ``covered``, its spare is at least the request's ``resv`` plus its size (Placement counts, below). A covered request is admitted by every bank that fits it. The counts used by the policies leave out ready blocks.

- ``PLACE_EARLY`` takes the earliest admitting bank from ``stage_pref`` to ``stage_hi``, then the earliest admitting bank from ``stage_lo``.
- ``PLACE_EMPTY`` takes the admitting bank with the most free units from ``stage_pref`` to ``stage_hi``, then from ``stage_lo``.
- ``PLACE_ROOM`` takes the admitting bank with the largest spare.
- When no bank admits, all three take the fitting bank with the largest spare.
- Ties go to the lower stage. A range of one bank (``stage_lo`` equal to ``stage_hi``) takes that bank when it fits, whatever the policy.

The bank choice takes five cycles. In the second cycle every bank gets a key of a rank and a value, and the banks meet in a tree of pairwise comparisons of keys, two levels per cycle, in which the larger key wins and the lower stage wins a tie.

.. list-table:: Bank key
   :header-rows: 1
   :widths: 14 46 40

   * - Rank
     - Bank
     - Value
   * - 3
     - admits and lies at or after ``stage_pref``, for ``PLACE_EARLY`` and ``PLACE_EMPTY``
     - zero for ``PLACE_EARLY``, free units for ``PLACE_EMPTY``
   * - 2
     - admits and lies before ``stage_pref``
     - as for rank 3
   * - 2
     - admits, for ``PLACE_ROOM``
     - spare plus 65,536
   * - 1
     - fits and does not admit
     - spare plus 65,536
   * - 0
     - does not fit
     - zero

A key is 2 bits of rank and 17 bits of value, so no path holds more than two 19-bit compares. The earliest-bank search of the rule replaced is folded into the tree, because equal values leave the choice to the lower stage. No sequencer starts a refill from the cycle a request is taken until its answer.

Placement counts
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Count, per bank
     - Kept in
     - Changes
   * - Free units F
     - ``pys_lpm_alloc_counts``
     - with every block that goes on or leaves a list, one cycle late (as today)
   * - Free units in blocks of order 10 or more
     - ``pys_lpm_alloc_counts``
     - the same, for the reserve (as today)
   * - Free units in blocks of order 6 or more, Fu
     - ``pys_lpm_alloc_counts``
     - the same, for blocks of order 6 to 15
   * - Reserved units Rc
     - ``pys_lpm_alloc_resv``, 20 bits
     - up by the ``resv`` of a granted bank request in the cycle of its answer, down by the ``resv`` of a ``free_req_t`` in the cycle the reclamation queue takes it
   * - Usable headroom U
     - ``pys_lpm_alloc_resv``, from Fu
     - U = Fu - 1,024, or zero when Fu is below 1,024
   * - Reservation R
     - ``pys_lpm_alloc_resv``, from Rc
     - R = Rc, saturated at 65,535
   * - Spare S
     - ``pys_lpm_alloc_resv``, registered, 18-bit signed
     - S = U - R, computed from Fu and Rc in the same cycle

The bank choice, the reserve rule and the refill of ready blocks decide on the list counts in this table (F, Fu and the count in blocks of the reserve order or more), which take in a tail or a free only as its blocks reach the lists. The count on ``bank_free_units_o`` and ``result_free_entries_o`` is kept apart and serves no decision.

A request carries the units r that its block adds to the reservation (``resv``), and the engine sends the same figure back with the block's free. Only a bank free that reaches the lists changes the count, so a free of size zero or one dropped as outside its memory leaves it alone. When a grant and a free of the same bank fall in one cycle, the grant is counted first. The admission compare S >= r + n uses the request's size n in units. A granted request that is refused later by the sequencer adds nothing. Because the counts follow the lists one cycle late and the spare is registered once more, a choice can see counts up to three cycles old, as it already sees list heads a few cycles old. A stale spare only changes which bank is preferred. Whether a block is granted is still decided by the sequencer on the lists as they are.

The reserved counts start at zero after reset and are never swept. Only IPv6 list and bitmap arrays above the last level and level-0 list nodes carry a reservation, so a bank that holds only IPv4 groups and leaves has R = 0 and its spare is its usable headroom. The count is subtracted when a free is taken rather than when its block reaches the lists, because a block that has been unlinked never grows again.

In the chosen memory, the block is the smallest ready block of order k or more. When there is none, it is the head of the smallest non-empty list of order k or more. The sequencer reads that head and answers, and in the cycle of the answer it moves the list head to the next block and puts the tail into its range queue. The tail runs from the block start plus the size to the end of the block, so it ends up as one aligned block for every set bit of 2^j minus the size, where j is the block order. The unlink of the popped block from its successor follows.

The choice is made on list heads and counts that can be a few cycles old. A block can leave the lists in that time, when a merge takes it off its list, when a refill that started before the request pops it, or when an earlier pop is still unlinking. When the chosen memory holds no fitting block at the time the request reaches its sequencer, or only one that would cut into the reserve of a request with ``reserve_ok`` clear, the sequencer reports a miss, and the front end handles the request as if the bank choice had found no candidate (below).

A sequencer takes an allocation only while its range queue (four slots) has a free slot for the tail. Frees leave one slot free for this reason.

No memory
---------

Until a tail or a free has reached its lists, its units are neither free nor allocated. The allocator therefore never refuses on the strength of the lists alone. When the bank choice finds no candidate for a legal request, or the chosen sequencer reports a miss, the front end runs a drain. The candidates are the banks from ``stage_lo`` to ``stage_hi`` that ``stage_mask`` leaves in, or the result memory.

- Every free that the reclamation queue took no later than the request (in an earlier cycle or in the same cycle) is passed to its sequencer. A deferred one waits until it is ripe, at most 47 cycles. Frees taken later stay in the queue until the answer.
- Every candidate memory puts its ready blocks into its range queue behind the ranges already there, and works off the range queue.
- The drain of a memory ends when its range queue is empty, no block is in progress or parked, no access waits for its answer and no ready block is held. Refills stay barred until the answer.
- Once every candidate has ended its drain, the request is placed once more on the lists as they then are. Only that answer can refuse. Nothing changes the lists of the candidates between the end of the drain and that answer, so the second choice cannot miss.

So an allocation is refused only when no block fits, within the reserve rule, after every free taken no later than the request and every tail of a candidate memory has reached its lists and every ready block of the candidates has been returned. Free space in a buddy allocator that always merges is a function of the set of free units alone, so the answer does not depend on timing. The engine frees nothing while it waits for an answer, so for the engine this covers every free it has made. Its wait for ``idle_o`` before its one retry stays as it is.

The drain costs the work that was already queued in the candidate memories, and it runs in all of them at the same time. It happens only when memory is short.

Ready blocks
------------

Every memory holds one ready block of each of orders 0, 2 and 4. In a bank these fit an IPv4 leaf (1 unit), a list node or IPv6 leaf (4 units) and a bitmap node (16 units). In the result memory they are arrays of 2, 8 and 32 entries. That is 63 slots of a valid bit and an 18-bit block address, 1,197 flops, and it keeps 21 units of every bank and 42 result entries off the free lists.

- A ready block is allocated as far as the lists and the head bits are concerned. It counts as held, never as free.
- An allocation takes the smallest ready block of its order or more in the chosen memory. The part beyond the request goes to the range queue as a tail.
- An empty slot is refilled by its sequencer when nothing else is waiting there and no allocation is in progress, through the same pop and unlink as an allocation. A slot is refilled only while its memory has at least 64 free units or pairs, only when the refill keeps the reserve, and never while the reserve of its memory is out (both below).
- The ready blocks of the candidates go back to the lists in a drain, as described under No memory.

Reserve
-------

The largest single allocation that a delete can need is a bitmap quarter array of 63 bitmap nodes in a bank (1,008 units, so a block of order 10, 1,024 units) and a result array of 254 entries in the result memory (127 pairs, so a block of order 7, 128 pairs). The reserve of a memory is one free block of that order or more.

A request with ``reserve_ok`` clear is not served by a memory when all of these hold:

- no ready block of its order or more is held there;
- no free list of its order or more, and below the reserve order, is non-empty;
- after the request, no free block of the reserve order or more would be left. The request uses its size rounded up to the reserve order, and the rest of the popped block comes back in blocks of the reserve order or more.

To decide this in the bank choice, each memory counts the free units that sit in blocks of its reserve order or more. A request is allowed when that count is at least the reserve block plus its own size rounded up to the reserve order. A refill needs twice the reserve block for the same reason. Requests with ``reserve_ok`` set ignore the reserve.

When a memory has no free block of the reserve order left, normal requests are not limited, because there is nothing left to keep. The reserve holds one block per memory, so it covers one large allocation of a delete in each memory, not several.

The bank choice decides on counts and list heads that can be a few cycles old, so the sequencer applies the same rule again to the block it actually takes. A block cuts into the reserve when it is popped from a free list of the reserve order or more while the memory's free units in blocks of the reserve order or more are fewer than the reserve block plus the request size rounded up to the reserve order. A ready block, or a block from a list below the reserve order, never cuts into the reserve. For a request with ``reserve_ok`` clear, a block that would cut into the reserve is a miss, handled as described under No memory. A refill is treated as a request with ``reserve_ok`` clear.

Blocks granted from the reserve
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An answer has ``from_reserve`` set exactly when its block cut into the reserve, which is only possible for a request with ``reserve_ok`` set. For each path that can serve a request:

- A ready block never sets it, because a ready block is never cut from the reserve (refill rule below).
- A free list sets it by the rule above, checked when the sequencer pops the list head.
- A tail that has not reached its lists serves nothing until it has, and then counts as a free list.
- After a drain, the second choice pops from the lists as they then are, and the rule above decides.
- The engine's retry after ``alloc_idle_i`` is a new request, with the same rule.

The bank choice does not prefer a bank that can serve a request without its reserve. This does not matter for the engine, whose requests with ``reserve_ok`` set all name one bank or the result memory.

When a memory answers with ``from_reserve`` set, its reserve is out. The tail of that block goes back to the lists as blocks below the reserve order, and those blocks must stay free so that the reserve can merge again once the engine has copied the array back into its old place and freed the block it had been granted. While the reserve of a memory is out, that memory refills no ready block. The reserve is back when the memory's free units in blocks of the reserve order or more reach one reserve block (1,024 units in a bank, 128 pairs in the result memory). Only a free can bring that about, because the pop leaves fewer than one reserve block in such blocks. A normal allocation may still take the tail blocks through the rule above. The engine makes no allocation between its grant from the reserve and the return of the reserve (update engine section, Restoring the reserve).

Free
----

A free names a range that was allocated, or a slice of one. The front end passes the oldest free out of the reclamation queue to the sequencer of its memory when that sequencer has at least two free range slots. For the result memory the address must be even, and a size in entries covers that many entries rounded up to pairs. Tails and returned ready blocks go through the range queue in the same way, in the order they were queued.

The sequencer cuts the oldest range into blocks from its high end. Each block is the largest aligned power-of-two block that ends at the end of what is left of the range and fits in it. The block is then merged upward:

1. At order 15 the block is pushed as it is.
2. When bit k of the block address is set and the buddy (the block address with bit k inverted) lies wholly in what is left of the range, the buddy is taken from the range and the block goes on with order k+1. This costs no access, because those units are being freed by this range and hold no free block.
3. Otherwise the head bit of the buddy is read. When it is clear the block is pushed.
4. Otherwise the buddy's head is read. The buddy is merged only when its stored order equals k. A set head bit with another order is a smaller free block inside a buddy that is partly live, so the block is pushed.
5. On a merge the buddy is unlinked, its head bit cleared, and the merged block goes back to step 1 with order k+1.

Take units 0 to 1 as A, 2 as B and 3 as C. Once B and then A are freed, the head bit at 2 is set but the order stored there is 0. A is not merged, and C stays live.

Because the range is worked from its high end and absorbs its own lower part, a whole allocation that is freed while its tail is still free comes back as one block, after one merge step per tail block and one push.

A push reads the old head of its list, writes its ``prev``, writes the new block and sets its head bit. An unlink reads and rewrites the blocks before and after, or moves the list head when there is none before, and clears the head bit.

Sequencer
---------

A sequencer works on one block at a time and keeps at most one access outstanding on its update port while it waits for read data. The head-bit RAM is its own, so a head-bit read or write costs one cycle and never waits. Its work, in priority order:

#. An allocation from the front end.
#. A parked block.
#. The oldest range of its range queue.
#. A refill of an empty ready slot.

A block in progress is set aside for an allocation before each step of its merge chain and before its push. Its address, order and next step are kept in a parking register, and it resumes once the allocation has been unlinked, ahead of any other range. A block parked in its merge chain resumes from step 1, so its buddy's head bit is read again, because the allocation may have taken the buddy. One block at most is parked, and it counts as held. An unlink or a push is never interrupted, because the free lists are inconsistent until it ends.

.. list-table:: Update port accesses
   :header-rows: 1
   :widths: 40 15 45

   * - Operation
     - Accesses, at most
     - Made of
   * - Pop of a list head
     - 3
     - read the head, read and rewrite the next block
   * - Push
     - 3
     - read and rewrite the old head, write the block. 1 into an empty list
   * - Merge step
     - 5
     - read the buddy, unlink it
   * - Absorbing part of the own range
     - 0
     -
   * - Merge test that fails on the order
     - 1
     - read the buddy
   * - Allocation from a ready block
     - 0
     - the tail is pushed later

Throughput
----------

At one million updates per second a command arrives every 400 cycles. With lookups in 74.4 percent of cycles, a memory that every lookup reads is idle in 102.4 of those 400 cycles. A bank that a lookup's path does not cross is idle more often. The allocator's work in one memory must fit in the idle cycles that the engine and the copier leave there, and the sequencer of each memory only competes for its own memory.

The counts below are the update-port accesses of one sequencer for one command, taken at their worst: every list of that memory is non-empty, every unlink has a block before and after it, and the old array merges back up to its own block order with its tail still free. When the merges continue up to order 15, each extra order costs one merge step of 5 accesses. A refill, when the command used a ready block, adds at most 18 (one pop and one push per order between the slot order and order 15, into lists that the pop found empty).

.. list-table:: Allocator accesses per command in its busiest memory
   :header-rows: 1
   :widths: 44 14 14 28

   * - Command
     - Allocation with tail
     - Free with merges
     - Total, and with merges to order 15
   * - Insert or delete in a node with room, result array of up to 16 entries
     - 9
     - 13
     - 22, at most 82
   * - Insert or delete of a leaf, leaf array of up to 16 leaves
     - 9
     - 18
     - 27, at most 82
   * - Insert or delete, result array of up to 255 entries
     - 21
     - 33
     - 54, at most 94
   * - Worst insert: conversion of a full list under a parent, bitmap array growing to 64 nodes and list array shrinking from 63 lists, both in one bank
     - 15 and 18
     - 28 and 23
     - 84, at most 144
   * - Worst delete: a bitmap node removed from the middle of a 64-node array
     - 18
     - 23
     - 41, at most 66

A delete that used the reserve frees the reserve block and the last element of its old array after its restore. Each merges at most up to the reserve order, so the restore adds at most 2 x (10 x 5 + 3) = 106 accesses in that memory, and only when the memory is full.

A command on arrays of up to 16 elements therefore needs at most 45 allocator accesses in its busiest memory, including a refill, and the copier four to eight more, against 102.4 idle cycles. For result arrays of up to 255 entries the allocator, the copier and the engine together need at most 101 of the 102.4, at 225 entries. A command mix whose result arrays are mostly small, as in a BGP-like table, leaves about 40 idle cycles of margin per update in the result memory. The worst single insert needs 144 allocator accesses and 160 copier accesses in one bank, about three update periods of that bank when every lookup reads it, and is absorbed by the range queue and the reclamation queue as long as such commands are rare. The update-rate run in ``make test`` (``measure_updates``) gives the measured figure for its command mix.

Reads wait for their data, so a sequencer also needs time. With lookups spread evenly at 74.4 percent an idle cycle comes at least once every four cycles, and round-robin among the engine, the copier and the allocator performs an allocator access within three idle cycles. An access then takes at most 14 cycles from its offer to the next offer, and about 6 on average. 45 accesses take about 270 cycles on average, within the 400 of one update period.

At 100 percent lookup load a memory that every lookup reads is never idle, and the allocator makes no progress there. Its range queue fills, the reclamation queue stops, and the engine stalls when the reclamation queue is full. Nothing is lost, and the work resumes when the load drops.

Reclamation lag
---------------

The lag of a freed block is the time from the commit that unlinked it to the cycle in which its last piece is on its lists. The engine queues a deferred free only once the answer to its commit write has come back, which is the cycle after the write was performed, so the hold in the reclamation queue counts from a commit that lookups can already see.

The bound applies with lookups spread evenly at 74.4 percent and commands at one million per second, with the allocator keeping pace, so that a ripe free finds room in its range queue. The free then waits behind at most four ranges of its memory, each of at most 78 accesses (a free of up to 1,024 units merging up to order 15), and behind the pops of allocations that go ahead of ranges, at most three per command of 3 accesses each. At 14 cycles per access the lag L satisfies L <= 47 + 14 x (4 x 78 + 9 x L / 400), which gives 6,446 cycles. The bound checked in the update-rate run is 6,500 cycles.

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

- Allocations are taken one at a time and answered in order.
- In one memory, the oldest range is worked off first, an allocation goes ahead of ranges between merge steps, and a parked block resumes before any other range.
- Frees reach a memory in the order they leave the reclamation queue. Different memories work in parallel and in no fixed order relative to each other.
- An allocation made within 46 cycles of a deferred free never gets the freed range.
- Freeing a range that is not allocated, or freeing it twice, is not allowed. A second free is reported as an internal error where the allocator can see it (Internal errors).

Internal errors
---------------

The allocator raises ``error_o`` for one cycle for each request or free block that correct operation never produces, in the cycle after it is seen. ``pys_lpm_top`` passes it to ERR_STATUS.ALLOC. Each condition is handled so that the free lists, the head bits and the free counts stay as they were, and the allocator goes on working.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Condition
     - Seen
     - Handling
   * - A free outside its memory: a bank free with a stage above 19 or an end beyond unit 32,768, a result free with an odd address or an end beyond entry 393,216, or a memory code that does not exist
     - At the free port, when the free is taken
     - Taken and dropped, like a free of size zero
   * - A block about to be pushed whose own head bit is already set
     - In the push, by a head-bit test before the first link access
     - The push is dropped, because a free block already starts there
   * - A merge test that finds the buddy heading a free block of a higher order than the block
     - In the merge check, from the stored order that the merge already reads
     - The block is dropped, because that free block already holds its units (or the lists are corrupt)
   * - A free whose ``resv`` would take its bank's reserved count below zero
     - At the reclamation queue, when the free is taken
     - The count stays at zero and the free is performed

Frees of size zero and frees for the root table are legal and are ignored without an error.

Both block checks are aimed at a range freed twice. The sequencer checks every block that it cuts from a range, so a range can raise ``error_o`` once per block. A block freed a second time is caught when a free block starts at its own address, or when its buddy heads a larger free block. A block that lies inside a larger free block starting anywhere else is not caught, because finding that block would need a search of the head bits. The checks read only the head-bit RAM and the link word that the merge reads anyway, so they cost no update-port access. The test before a push adds three cycles to every push.

The reclamation queue and the range queues cannot overflow, because each takes a free only with a handshake that it controls, so they have no condition of their own.

The unit testbench checks ``error_o`` in every cycle. An assertion (``error_unprovoked_a``) fails when ``error_o`` rises in a simulation that was not started with ``+internal_error_allowed``. The allocator testbench sets the same permission through the backdoor (``pys_lpm_alloc_allow_error``) only around the cases that provoke an error.

Reset
-----

Reset empties the reclamation queue and every range queue, and puts the list heads into the starting state: one free block of order 15 at unit 0 of every bank, and six blocks of order 15 pairs in the result memory linked in address order. Every sequencer then writes its 2,048 head-bit rows, setting only the bits of its starting blocks, and writes its starting heads on its update port. ``sweep_done_o`` rises when every sequencer has done both, 2,049 cycles after the first cycle with ``rst_ni`` high. The ready slots start empty and are filled after the sweep, so ``idle_o`` rises later than ``sweep_done_o``. Nothing depends on other RAM contents, because a head is only read after its head bit has been seen set, or through a list link.

Latency
-------

We measured these with ``make -C dv/unit/alloc run`` (seeds 1 to 3), counting from the request handshake unless noted. The port models performed every request in the cycle after it was taken unless noted.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
   * - Allocation from a ready block, request to answer
     - 7
   * - Allocation from the free lists, request to answer
     - 11 or 12, or 6 for a request refused at once
   * - Allocation answered after a drain and a second bank choice
     - 12 to 298, 107 on average. The shortest are refusals in which the mask leaves no candidate to drain.
   * - Second, third and fourth of four back-to-back allocations, valid to answer
     - 14, 21 and 28
   * - Allocation in the memory of a merge chain of at least twelve steps, offered at any point of it, valid to answer
     - 7 to 27, 10 on average, checked against 32
   * - Immediate free, request to idle
     - 18 to 736, 96 on average
   * - Deferred free, request to idle
     - 64 to 718, 128 on average
   * - Allocation with each port idle in 60 percent of cycles and overlapping frees, request to answer
     - 7 to 1,018, 19 on average

The longest waits with busy ports are allocations that met a stale choice or no candidate and waited for a drain.

Limits
------

- A giveback returns every ready block of the candidate memories, even those that cannot help the request.
- The reserve is one block per memory. A delete that needs two large arrays in the same memory can still fail when memory is full.
- A sequencer keeps only one read outstanding, so its speed in a busy memory is set by the round trip of each read.
- A tail goes back as aligned blocks smaller than the array it came from. An array of more than 2^(k-1) units therefore needs a free block of order k, and the tails of its neighbours cannot hold it. A bank whose arrays sit just above a power of two and that gets no small requests keeps up to a third of its units free in tails. We saw this with the list arrays of level-1 nodes, which grow by copying from 4 to about 84 units, until every further growth in one bank was refused while about 10,000 units were free in blocks of 4 to 32 units. The usable headroom leaves such tails out, so a bank in that state admits no new group, and a group that grows there moves within its window (update engine section).
- A reservation is the present size of an array, enough for one copy of it. Residents that keep growing after their bank closed to new blocks can still use up its headroom, and a resident with a window of one bank then has only what is left. The placement rule keeps such windows rare (specification, Placement of nodes in stages), and nothing proves that it does so for every table.
- A usable block of order 6 serves any list growth, but a quarter array of more than 32 lists needs order 7 or 8, which the usable count does not see.

Verification
------------

The unit testbench (``dv/unit/alloc``) drives the allocator from C++ with a memory model on each of the 21 update ports. Each port model takes a request when its register is free and performs it in a later cycle that its random lookup load leaves idle, then answers one cycle later. The memories start from random contents. The reference model keeps the owner of every unit and pair and the number of free units in every aligned block. Because free buddies are always merged, the free blocks are exactly the fully free aligned blocks whose parent is not fully free. The testbench reads the ready blocks through the backdoor, checks that each lies on units the model holds free, and takes them out of the model's free space. From that, the reserved counts it keeps from the requests granted and the frees it sent, the placement rules, the no-memory rule and the reserve rule, the model predicts the answer, the bank, and the ready block or block order of every allocation made while nothing else is in flight.

After every operation, the testbench audits every free list through the memory models (order, both links, head bit) against the model's free blocks, reads every head-bit row, and checks the free counts on the ports and the backdoor. In every cycle the count on each port must be at least the memory less its live blocks, its ready blocks and the frees still in the reclamation queue, where a ready block that comes or goes and a free that leaves the queue may reach the port up to two cycles late. It reads the reserved count and spare of every bank through the backdoor one cycle after ``idle_o`` rises, when the spare register has caught up. Ready blocks must show as held, and allocated, free and ready units must add up to the memory. In every cycle ``reclaim_level_o`` must be at most 32, zero while ``idle_o`` is set, and 32 whenever a deferred free is held off. It also checks that no port writes a live unit, a ready block, or a unit less than 46 cycles after its deferred free. The tests are:

- reset and sweep, and a reset in the middle of traffic with an allocation offered in the first cycle after reset;
- the A, B, C sequence above, on a block of four wherever it was placed;
- placement under the three policies, with preferred and low ranges, banks that admit and banks that only fit, negative spares, covered requests, ties, candidates without a large enough block, and frees that lower a bank's reservation, including one that would take its count below zero;
- exhaustion of a bank and of the result memory, with refused requests that change nothing, where the last block needs ``reserve_ok``;
- a bank, and the result memory, filled so that the only block that fits is the tail of an earlier split that has not reached the lists, where the request must be served;
- a free and an allocation in the same memory in the same cycle, with the memory nearly full, where the allocation must be served;
- a deferred free that is not reused before 46 cycles, with ``reclaim_level_o`` at 1 while it waits, and a queue driven full;
- four allocations back to back, answered while the earlier tails wait;
- an allocation offered at every point of a long merge chain in its memory;
- every ready block held once idle, requests answered from them, and each used slot refilled;
- a bank and the result memory filled by requests without ``reserve_ok`` until they are refused, with one block of the reserve order left, followed by a 63-node bitmap array and a 254-entry result array with ``reserve_ok``;
- one free in every memory at once while the port of bank 3 is never idle, where the other 20 memories must put their blocks back within 2,000 cycles;
- ``from_reserve`` on every path that serves a request with ``reserve_ok`` set: a ready block, a list below the reserve order, the last block of the reserve order, a block of the reserve order while a second one is free, and a second choice after a drain, each predicted by the model;
- a request without ``reserve_ok`` whose only fitting block would cut into the reserve, which must be refused and change nothing;
- no refill in a memory while its reserve is out, with ready slots emptied by requests, and the refills resuming once the reserve block is freed and merged;
- random allocations, with and without ``reserve_ok``, and frees of whole blocks and slices, in sequence and overlapping, with random port stalls.

``make -C dv/unit/alloc run`` builds it with assertions on and random initial state and runs seeds 1 to 3.

An assertion in ``pys_lpm_alloc_range`` checks that the range at the head of a range queue is finished within 420 accesses of its sequencer, which bounds a range of up to 30 blocks with up to 60 merges.

The per-memory update ports follow the contract given under Update access paths in the memories section. A request is performed in a later cycle than the one in which it was taken, and the sequencer waits for every answer.

Testbench backdoor
------------------

With ``PYS_LPM_BACKDOOR`` defined, the allocator registers its scope as kind ``alloc`` and exports these functions. Memory 0 to 19 is a bank and 20 the result memory.

.. list-table::
   :header-rows: 1

   * - Function
     - Returns
   * - ``pys_lpm_alloc_free_units(memory, units)``
     - Free units on the lists, or free entries for the result memory
   * - ``pys_lpm_alloc_head(memory, order, valid, addr)``
     - Head of one free list, in units or in pairs
   * - ``pys_lpm_alloc_held_units(memory, units)``
     - Units or entries that are neither free nor allocated, in the reclamation queue, the range queue, the block in progress or parked, and the ready blocks
   * - ``pys_lpm_alloc_queued_units(memory, units)``
     - The part of the held units that is still in the reclamation queue
   * - ``pys_lpm_alloc_ready_units(memory, units)``
     - The part of the held units that sits in ready blocks. It stays held while the allocator is idle.
   * - ``pys_lpm_alloc_ready(memory, slot, valid, addr, order)``
     - Ready block in slot 0 to 2, in units or in pairs
   * - ``pys_lpm_alloc_reserved(memory, reserved_units, spare_units)``
     - Reserved count Rc and spare S of bank 0 to 19, zero for the result memory

Each head-bit RAM registers as kind ``ram`` (``g_mem[m].u_seq.u_links.u_head_bits.u_ram``, 2,048 rows of 16 or 96 bits).
