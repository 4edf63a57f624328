Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. They worked concrete cases through it and reported faults they could show. A second reading of the plan against the requirements added four cases. The table keeps each case, its severity, what was changed and what covers it. The status column says whether the covering test or run exists and passes today.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Load 10.0.0.0/8, then 10.1.2.0/24, then 10.1.3.0/24. With a single child stage per node, the lone /24 leaf was placed late and fixed the stage of every child of the level-0 node, so the level-1 node and its level-2 child that the third route needs had no legal stage. The /16, /24, /25 table loaded in that order failed the same way.
     - Data corruption or false no-memory
     - Each node keeps two child stages. Leaf arrays may sit in any later bank, list and bitmap arrays stay within the limit of their level.
     - Top-level tests ``review_doc_order`` and ``review_stage_order``, engine unit test ``late_placement`` with banks pre-filled
     - Passes
   * - A commit rewrote an anchor in two column RAMs but a lookup used one column in the same cycle, so only half was written and the next lookup read a new bitmap with an old base.
     - Data corruption
     - The update port is granted per stage and a granted write covers all its columns in the same cycle. Commit spacing and reclamation count from the cycle the write is taken.
     - Node bank assertions ``write_one_cycle_a`` and ``write_columns_a``, the node bank proof of ``make formal``, the split-commit variant of ``make model``, random top-level traffic with commits
     - Passes
   * - A result memory of 256K entries with power-of-two arrays fills at 163,840 routes, and a 256K BGP-like table needs about 282K entries.
     - Capacity missed
     - 393,216 result entries and arrays trimmed to their exact size in pairs.
     - ``capacity_ipv4`` in ``make capacity``
     - Fails, first no-memory at route 42,124 of 262,144 (a level-1 list group whose only legal bank holds only split tails and the reserve)
   * - Result entries packed several to a word and copied whole, so growing one array into the free half of a word overwrote a neighbour's live entry.
     - Data corruption
     - The result memory has one RAM per entry lane with its own enable, and copies write only their own entries.
     - Copier unit test with live neighbours in the same rows, top-level test ``review_shared_row``
     - Passes
   * - With memory full, a delete must build a smaller array before the old one is freed, so it fails and the host can never drain the table. Whether a command failed also depended on the timing of reclamation.
     - Control-plane lockup
     - A reserve per memory for deletes and next-hop changes, and one retry after the reclamation queue drains.
     - Top-level test ``memory_exhausted`` (fill to no-memory, delete every route, audit that all memory returns), allocator unit test of the reserve
     - Passes, with the limits in the README's known issues
   * - Allocate A (units 0 and 1), B (2) and C (3), free B and then A. A one-bit free mark let A merge with 2 and 3 while C was live.
     - Data corruption
     - Free blocks hold their order and both links in their head unit, a side bit marks free heads, and a buddy merges only when its head bit is set and its order matches.
     - Allocator unit test ``finding6_buddy_order``, audit after every commit in the top-level tests
     - Passes
   * - A 16K IPv4 table spread evenly has about 14K lone prefixes, which at 16-byte leaves and power-of-two arrays cost about 23.8 bytes per prefix.
     - Density missed
     - 8-byte IPv4 leaves and exact-size arrays.
     - Top-level tests ``density_bgp`` and ``density_even``
     - Passes, 11.09 bytes per prefix on the BGP-like table
   * - With 18 stages each IPv6 level had three banks, too few for 8,192 customer /56s with eight /64s each or 64K /48s eight to a /41.
     - IPv6 capacity missed
     - 20 stages, so each IPv6 level has five banks, and 16-entry lists.
     - ``capacity_customers`` and ``capacity_aggregates`` in ``make capacity``
     - Both fail, first no-memory near route 17,000 of 65,536
   * - A /128 below a level-0 node needs 119 skipped bits, more than a 128-bit leaf holds, so chains of single-entry lists filled three banks.
     - IPv6 capacity missed
     - 256-bit IPv6 leaves that hold the whole prefix.
     - Top-level test ``review_deep_host``, capacity run of 64K random /128s
     - Directed test passes. ``capacity_hosts`` fails, first no-memory at route 18,023 of 65,536
   * - 32,768 IPv6 /64 regions, each holding two /128 hosts that first differ at bit 126, need a list node at each of levels 8 to 15 per pair, about 8 MiB against 3 MiB of banks those levels may use.
     - IPv6 capacity missed
     - None yet. A skip node that lets an internal node stand for a run of single-child levels would fix it.
     - Top-level test ``review_ipv6_pairs`` (cost per pair, projected), ``capacity_ipv6_pairs`` in ``make capacity``
     - Open. ``review_ipv6_pairs`` fails and is listed as a known failure
   * - An early small table puts a level-0 node in the emptiest bank (16), which confines a later large IPv4 table's levels 1 to 3 to banks 17 to 19 and fails at about 32K routes.
     - IPv4 capacity missed
     - Internal nodes take the earliest legal bank with at least 4,096 free units, and only leaves take the emptiest bank. A copy refused in its full bank moves the node's whole group: a leaf group to any bank after the node, an internal group to a bank between the node and its old bank.
     - Engine unit test ``copy_move`` (both groups), top-level test ``review_early_bank`` (projected), ``capacity_early_bank`` in ``make capacity``
     - Placement fixed and group moves built. ``copy_move`` passes. ``review_early_bank`` still fails and is listed, because its projection ignores moves.
   * - With memory full apart from the reserve, a small delete takes one pair from the reserve and the old pairs are freed elsewhere, so the next large delete finds no block of the reserve's size and fails.
     - Control-plane lockup
     - The allocator flags a block granted only through the reserve. After such a delete the engine keeps the old block, waits out the commit spacing, copies the new array back into it, rewrites the anchor without a new version and frees the reserve block, all before the next command.
     - Top-level test ``review_reserve_restore`` (the same sequence in a full bank), engine unit test ``reserve_restore``, allocator unit tests ``from_reserve_bank``, ``from_reserve_result`` and ``from_reserve_drain``
     - Passes
   * - 8,192 /17 regions holding two /24s each cost a 32-byte list and two results per pair, 18.5 bytes per prefix against a target of 16.
     - Density missed for clustered pairs
     - None yet. A 2-unit list for up to four entries would bring such pairs to about 10.5 bytes per prefix.
     - Top-level test ``review_pair_density`` (projected), ``capacity_pair_density`` in ``make capacity``
     - Open. ``review_pair_density`` measures 18.76 bytes per prefix, fails and is listed as a known failure

Allocator and update path rebuild
---------------------------------

Giving every memory its own allocator sequencer and update path changed the allocator's structure and the update bus, so the changed specification was reviewed before its RTL by a reviewer with no part in it. The rows below are the faults it showed, and one found while writing the allocator tests.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - With update requests held until the memory is free, a commit taken at t can be performed much later. Frees queued and the version raised from the take let a block be reused while lookups that read the old anchor are still in flight.
     - Data corruption
     - The commit counts from the answer of the anchor write, one cycle after it is performed, for the version, commit spacing and deferred frees.
     - Engine unit tests with accesses performed one to four cycles after the take, top-level ``publication_*`` tests and the harness reclamation check
     - Passes
   * - A block parked in its merge chain resumes after an allocation popped its buddy, reads a stale head with a matching order and unlinks a live block, so the next allocation overlaps it.
     - Data corruption
     - A parked block resumes from the start of its merge step and tests the buddy's head bit again.
     - Allocator unit test ``preempt_merge_chain``, with the audit after every operation
     - Passes
   * - A request placed on stale list heads reaches its sequencer after a merge, a refill or an earlier pop took the block. Nothing said what the sequencer does then.
     - Hang or false no-memory
     - The sequencer reports a miss, and the front end drains the memory and places the request again.
     - Allocator unit tests ``tail_returning_bank``, ``tail_returning_result`` and ``random_stream``
     - Passes
   * - The drain waited for a quiet memory, which included no refill due, while refills were barred until the answer, so the drain never ended.
     - Hang
     - The drain of a memory ends when its range queue is empty, nothing is in progress or parked, no access is outstanding and no ready block is held.
     - Allocator unit tests ``ready_giveback`` and ``tail_returning_bank``
     - Passes
   * - Tails were pushed without the merge test, so a returned ready block or a free that overtook its own tail left free buddies split for good.
     - False no-memory
     - Tails get the merge test, the tail is queued in the cycle of the answer, and returned ready blocks queue behind the ranges already there.
     - Allocator unit tests ``ready_giveback`` and ``random_quiet``, with an audit that the free blocks are the canonical ones
     - Passes
   * - Free costs counted list-head unlinks only. Result arrays above about 100 entries overran the idle cycles of the result memory at 74.4 percent lookup load.
     - Update rate missed
     - A range is cut from its high end and absorbs its own lower part without port accesses, so a freed array costs one merge step per tail block and one push.
     - Top-level ``measure_updates``
     - Passes, see the README for the figure
   * - The reclamation-lag bound used a range queue depth that was not given and left out allocations that go ahead of ranges.
     - Unclear specification
     - The range queue depth of four and the allocation pops are counted, for a bound of 6,500 cycles under the stated load.
     - Top-level ``reclaim_lag``
     - Passes, worst lag 4,576 cycles
   * - Several documents still said an update request is performed in the cycle it is taken.
     - Unclear specification
     - Every unit section now gives the held-request contract of the memory wrappers.
     - Lint and the unit tests of the copier and engine under the new contract
     - Passes
   * - A free and an allocation in the same memory in the same cycle, with memory full, refused the allocation because the free was still in the reclamation queue.
     - False no-memory
     - The drain passes every free that the reclamation queue took no later than the request, waiting out deferred ones, before placing again.
     - Allocator unit test ``free_alloc_same_cycle``
     - Passes

Shrink, moves and reserve restoration
-------------------------------------

The specification of shrink on delete, moving a copied array to another bank and restoring the reserve was reviewed before its RTL in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Deleting 11.1.0.0/16 from a level-0 list holding 10.0.0.0/8 and a leaf for 11.1.0.0/16 built the collapsed leaf from the command's key, giving 11.0.0.0/8 with the next hop of 10/8.
     - Data corruption
     - The leaf takes the path bits from the key and the remaining route's bits from its own bitmap position.
     - Engine unit test ``collapse`` with a shape and lookup audit after every command
     - Passes
   * - A collapse under a parent freed the top of the chain twice, and a bitmap shrink freed the bitmap node twice and could free the result array it kept.
     - Data corruption
     - Collapse and shrink have their own rows in the table of freed blocks, so each block is freed once and only when it is unlinked.
     - Engine unit tests ``collapse``, ``bitmap_shrink`` and ``shrink_refused`` with an ownership audit after every command
     - Passes for collapse
   * - A collapse where the remaining route and the deleted entry are of different kinds leaked one array, and a later delete after a collapse that was left out had no stated frees.
     - False no-memory under churn
     - Both arrays of the collapsed node are freed, and after a left-out collapse the plain delete frees apply.
     - Engine unit tests ``collapse`` and ``collapse_refused`` with a leak audit
     - Passes
   * - After a reserve restoration the freed reserve block was still in the reclamation queue when the next delete allocated, so a later large delete found no block of the reserve's order.
     - False no-memory on a delete
     - The engine waits for the allocator to go idle after a restoration before it completes the command.
     - Engine unit test ``reserve_restore``, whose bench fails a completion before the reserve block is back on the free lists, and top-level ``review_reserve_restore``
     - Passes
   * - The reserve block was freed as soon as the restore write was taken. When lookups hold the anchor's bank, that write is performed later, and the freed block could be linked into a free list while lookups still read the array in it.
     - Data corruption
     - The reserve block is queued only after the answer of the restore write, so its hold counts from a cycle in which lookups see the old array again.
     - Engine unit test ``reserve_restore``, whose bench fails a free of the reserve block before that answer
     - Passes
   * - The restore copied the array back to the start of the old block. Where the old array is a slice of a larger block, such as one quarter's leaves in a bitmap node's leaf array, this overwrote other quarters and freed live leaves.
     - Data corruption
     - The copy back, the rewritten base and the freed element follow the old array's own base and element count.
     - Engine unit test ``reserve_restore`` with a table audit after every command. Its random traffic does not single out a quarter slice.
     - Passes
   * - A group move during a list-to-bitmap conversion copied the parent's list array unchanged, so a lookup for the next list child walked the wrong subtree.
     - Data corruption
     - Every array of a moving group is copied with its own edit. Only inserts move groups.
     - Engine unit tests ``copy_move`` and ``convert_move``
     - Passes
   * - An internal group placed in the stage right after its node could never move, so an IPv6 split got no-memory while later stages were nearly empty.
     - Capacity missed
     - An internal group may also move to a later bank, up to the limit of its level and before the smallest child stage of its nodes.
     - Engine unit test ``copy_move``, top-level ``review_early_bank``
     - ``copy_move`` passes. ``review_early_bank`` is a known failure, because its projection per bank ignores moves.
   * - The rules for a shrink that was left out were unclear, and a refusal while the allocator was busy could leave it out at random.
     - Unclear specification
     - A refused shrink waits for the allocator to go idle and tries once more. A node left out waits for a delete of its own entries.
     - Engine unit test ``collapse_refused``
     - Passes

Group moves for a conversion and a removal copy
-----------------------------------------------

Moving the parent's internal group in a conversion and the leaf group of a split's removal copy was specified before its RTL and reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Load 10.1.0.0/16 and 10.1.1.0/24, so the level-0 list holds one list child in bank 1, fill that child to 16 entries and fill bank 1. Inserting 10.17.0.0/16 converts the child, and the parent's bitmap array is refused in bank 1. The specification moved a group only when the refused array already held elements, so the insert ended in no-memory while later banks were nearly empty.
     - False no-memory
     - A move starts from any exact request refused in the stage of a group that holds elements. An empty refused array is written directly in the new bank.
     - Engine unit test ``convert_move`` (a parent without a bitmap array)
     - Passes
   * - The new bank of a moving group is chosen for the refused array alone. A bank with enough free units for early placement but only small blocks takes the bitmap array of one quarter and refuses a larger list array of another quarter, and the retry after idle chose the same bank again, so the insert ended in no-memory while a later bank could hold the whole group.
     - False no-memory
     - A refusal of the group's other arrays in the new bank S gives back the command's blocks and starts its allocation again with the group's range from S + 1, until the range is empty.
     - Engine unit test ``convert_move`` (a bank cut into 16-unit runs)
     - Passes

Shared update bus row
---------------------

Sharing one bus row between the engine and the copier, with a narrow link path per allocator sequencer, changed the arbiter and every wrapper's update port, so the specification was reviewed before its RTL in the same way. The first rule gave the row, when the engine and the copier were picked in two memories in one cycle, to the master that a one-bit round robin favoured.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - The stated bound of three ready cycles failed for the engine and the copier. The engine, the copier and allocator 3 wait at bank 3, and the copier's next request after its read there is a write to bank 7. Bank 3 grants the copier and then the allocator, lookups hold bank 3 until the copier's write waits at bank 7, and the one-bit round robin then gives the row to the copier, so the engine is taken in its fourth ready cycle. The copier can wait four in the same way behind two allocator writes and one engine access.
     - Starvation bound wrong
     - The row owner is decided a cycle ahead and kept until it is taken. The bounds were derived again for that rule: an allocator port within three ready cycles, the owner within two in which it may go, and a waiting master after at most one take of the other.
     - ``alloc_served_a``, ``owner_served_a`` and ``row_turn_a`` in the arbiter proof of ``make formal`` and in simulation, and the matching checks of the copier unit testbench
     - Passes (``make formal``, copier unit testbench)
   * - The row select waited for the picks in the engine's and the copier's memories, a 22-way reduction and the round-robin decision, before it fanned out to about 1,060 multiplexer inputs and the row wire. The copier's path through the arbiter's ready had measured 1.80 ns on the previous arbiter, so the estimate of 1.7 ns for the longer path did not hold.
     - Timing missed
     - ``row_owner_q`` selects the row straight from a flop, and each memory's grant uses only its own pick.
     - Unit synthesis of ``pys_lpm_upd_arb`` (``make -C syn synth DESIGN_NAME=pys_lpm_upd_arb``)
     - Open. The unit synthesis gives 57,302 cells, but its timing report did not finish, so the path has not been timed
   * - It was not said whether a request held back by the one-memory rule is a candidate. If it were, the engine could take the row for a request that cannot go, or be granted a second memory while its answers still come from the first, which breaks the answer order.
     - Unclear specification, answer order broken
     - A request held back by the one-memory rule, or one of the master without the row, is a candidate nowhere.
     - ``eng_one_memory_a``, ``copy_one_memory_a`` and ``owner_only_a`` in the arbiter proof and in simulation
     - Passes (``make formal``)
   * - The wait bound for the engine and the copier and the rule that the two are never taken together had no concurrent assertion, and the formal notes still showed the old arbiter's properties and result.
     - Rule broken (property without SVA)
     - Every property of the arbiter proof is named with its concurrent assertion, and the formal notes show the proof as not run until it has been run on the new arbiter.
     - ``make formal`` and the copier unit testbench with assertions on
     - Passes
   * - The memory and implementation notes gave the copier's cost table, its passing testbench and the per-memory arbiter as current results.
     - Results stated for another design
     - They are marked as measured on the previous arbiter until run again.
     - Copier unit testbench and unit synthesis of the arbiter
     - Passes, with the copier figures measured again on the shared row
   * - The notes said that the copier keeps to one memory during a copy, which a group move between two banks does not.
     - Unclear specification
     - The copier addresses one memory at a time and waits for its last answer at each switch.
     - Copier unit testbench (group moves between banks)
     - Passes
