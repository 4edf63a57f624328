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
     - Top-level test ``memory_exhausted`` (fill to no-memory, delete 4,128 routes in CI and every route in ``make test-long``, audit that every freed unit returns), allocator unit test of the reserve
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
     - Skip nodes, which let one node stand for a run of single-child levels, are specified and not built (Skip nodes and 2-unit lists, below).
     - Top-level test ``review_ipv6_pairs`` (cost per pair, projected), ``capacity_ipv6_pairs`` in ``make capacity``
     - Open. ``review_ipv6_pairs`` fails and is listed as a known failure
   * - An early small table puts a level-0 node in the emptiest bank (16), which confines a later large IPv4 table's levels 1 to 3 to banks 17 to 19 and fails at about 32K routes.
     - IPv4 capacity missed
     - Internal nodes take the earliest legal bank with at least 4,096 free units, and only leaves take the emptiest bank. A copy refused in its full bank moves the node's whole group: a leaf group to any bank after the node, an internal group to a bank between the node and its old bank.
     - Engine unit test ``copy_move`` (both groups), top-level test ``review_early_bank`` (projected), ``capacity_early_bank`` in ``make capacity``
     - Placement fixed and group moves built. ``copy_move`` passes, and ``capacity_early_bank`` loads all 131,072 routes on the placement rule as built.
   * - With memory full apart from the reserve, a small delete takes one pair from the reserve and the old pairs are freed elsewhere, so the next large delete finds no block of the reserve's size and fails.
     - Control-plane lockup
     - The allocator flags a block granted only through the reserve. After such a delete the engine keeps the old block, waits out the commit spacing, copies the new array back into it, rewrites the anchor without a new version and frees the reserve block, all before the next command.
     - Top-level test ``review_reserve_restore`` (the same sequence in a full bank), engine unit test ``reserve_restore``, allocator unit tests ``from_reserve_bank``, ``from_reserve_result`` and ``from_reserve_drain``
     - Passes
   * - 8,192 /17 regions holding two /24s each cost a 32-byte list and two results per pair, 18.5 bytes per prefix against a target of 16.
     - Density missed for clustered pairs
     - 2-unit lists for up to four entries, specified and not built, bring such pairs to about 10.5 bytes per prefix.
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

Placement windows, skip nodes and small lists
---------------------------------------------

The revision of the plan after the first capacity loads (group windows, IPv6 path compression with skip nodes, and 2-unit lists) was reviewed before its specification in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - IPv4 with a gap of 4. A level-0 node in bank 0 has its list array in bank 4, holding a skip at level 1 (k = 2) whose target is in bank 6. Banks 1 to 4 lose their large blocks and two /16 inserts move the group to bank 5. Inserting 20.1.2.0/24 then needs a level-2 node strictly between banks 5 and 6, so every route of length 9 to 24 below 20.0.0.0/9 gets a false no-memory, or a wrong result if the new node is placed at or after the target.
     - False no-memory or data corruption
     - A skip with its target in stage t counts as a child in stage t-k+1 in its group's window, the family limit stays in the window, and the levels that a split of a skip re-creates take a gap of 1 (specification, Placement of nodes in stages).
     - Top-level test that fills the early banks, moves the group holding a skip, then splits the skip at every level
     - Not built (skip nodes)
   * - An IPv6 gap spent on levels 1 to 6 puts a level-7 node at stage 11, its limit, so levels 8 to 14 get one bank each. With 2000::/3 down to 2001:db8::/48 loaded, the 32,768 /128 pairs below 2001:db8::/49 need 131,072 units of level-8 skips in bank 12 and fail near pair 7,700. The customer profile's level-7 lists land in bank 11 alone.
     - Capacity missed, false no-memory
     - No fixed IPv6 gap. A spare stage is spent only where the group holding the node is a bitmap node's group or the next bank does not admit, and the rule is derived from every profile with the placement model. A 21st stage is not needed by any profile that the model can replay.
     - ``capacity_ipv6_pairs`` with the aggregates above the pairs loaded first, ``capacity_customers``, ``capacity_hosts``, and the figures of ``make placement``
     - Specified, not built. The model places the customer, host and pair profiles in full, the pairs only under the skip rows changed after the review of skip nodes (below).
   * - A level-0 list array with 2-unit elements (a list of two /16s) receives a skip node for a /32 pair, or a bitmap node whose quarters have 2-unit and 4-unit list arrays shrinks to one list by quarter copies. One element is read at the wrong size.
     - Data corruption
     - A skip node is always a 4-unit element and its array is never narrowed. A shrink that meets mixed element sizes rebuilds the small lists in 4-unit form with engine writes, charged to the delete's budget and reserve.
     - Directed top-level tests of both cases with lookups checked under traffic
     - Not built (skip nodes and 2-unit lists)
   * - 512 /9 regions each holding 13 /17 pairs of /24s and one /17 with six /24s. The six-entry list makes all 14 sibling lists 4-unit, 17.5 bytes per prefix against 16.
     - Density limit exceeded on that table
     - Kept as a limit of the per-array element size and measured. The BGP-like target does not depend on it.
     - Density run of this table reported beside ``density_bgp``
     - Not built (2-unit lists)

Placement rule
--------------

The first placement rule of the specification (an IPv4 gap, admission by usable headroom less a flat reservation per IPv6 group, and moves of both groups of a node) was reviewed before its RTL in the same way, with variants of the placement model. Every row below except F10 and F12 was fixed by revising the rule in the specification (Placement of nodes in stages). The revised rule is built except for the skip rows and the leaf gap of F9 with the changes of F11 and F14. F11 to F14 were found when the gap of 5 was reviewed with the placement model. The top-level tests ``window_full_ipv4``, ``window_full_ipv6``, ``move_double_ipv4`` and ``move_double_ipv6``, which fail on the rule it replaced, pass on it. No capacity load has been run on it.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - F1. 64 IPv6 VRFs of 18 routes (2001::/16, 2002::/16 and sixteen /32s). Each level-0 bitmap node's group holds one 4-unit list but reserved 2,048 units, so banks 1 to 4 admitted nothing. ``customers-ipv6`` in VRF 300 then spent all four spare stages on its level-1 array, and its level-7 lists were refused at route 17,371 in bank 11, their only bank. ``aggregates-ipv6`` failed the same way at 17,670.
     - Capacity missed
     - A bank reserves the units of the IPv6 list and bitmap arrays it holds, not a flat figure per group. An IPv6 first list or bitmap array spends at most one spare stage unless neither of the two banks after its node admits it.
     - Placement model case F1, top-level test with the small VRFs loaded before the customer profile
     - Built, no top-level test of this load. The model places both loads in full.
   * - F2. 3,640 IPv6 VRFs of 18 routes, one after another. A level-0 list fell back to bank 0 with its list child in bank 1, so its conversion had only bank 0, which was full. Refused at route 35,748.
     - False no-memory
     - Each level-0 list reserves 16 units in its bank, and its conversion's bitmap node is placed in the list's own bank when it fits there.
     - Placement model case F2, top-level test of late level-0 conversions with the early banks pre-filled through the backdoor
     - Built, no top-level test of this load. The model places all 65,520 routes.
   * - F3. 128 IPv4 VRFs with a 16-entry level-0 list, the 4,096-VRF profile in the other VRFs, then one more /16 in each of the 128. Banks 0 to 3 were at 97 percent with only the reserve, so 110 of 128 conversions were refused.
     - False no-memory
     - As F2, for both families.
     - Placement model case F3, the same top-level test in IPv4
     - Built, no top-level test of this load. The model refuses no conversion.
   * - F4. 20,480 IPv6 hosts under 256 level-1 lists that convert after their groups opened in bank 2. One leaf array per group was placed in bank 3, so 253 groups had a window of one bank, and a quarter array was refused at route 8,662 while banks 3 to 19 were 94 percent free.
     - False no-memory, capacity missed
     - IPv6 leaf arrays prefer node stage + 2 onwards, and a node whose parent is a bitmap node opens its list or bitmap array at node stage + 2 when that bank admits it, so such groups keep a window of at least two banks.
     - Placement model case F4 and ``capacity_hosts``
     - Built. The model places the case and ``hosts-ipv6`` in full, and ``window_full_ipv4`` and ``window_full_ipv6`` pass. ``capacity_hosts`` not run.
   * - F5. IPv4 groups entered a bank whose headroom IPv6 groups had reserved and grew there by exact copies, which were never admission-tested. The bank's usable headroom fell to 1,536 against 24,576 reserved, and an IPv6 group with a one-bank window was refused.
     - False no-memory
     - A copy of a group that reserves nothing stays in its bank only when the bank admits it, and otherwise the group moves, admitting banks first. A group copies in place without admission only when no bank of its window can take it.
     - Placement model case F5, top-level test with an IPv4 table growing in a bank that holds IPv6 bitmap groups
     - Built, no top-level test of this load. The model places every part.
   * - F6. A split moves a level-1 bitmap node's internal group (12 units) into bank 5, whose one free 1,024-unit block the node's leaf group then needs for its four arrays. The leaf context marked bank 5 and the internal context kept it, so the command answered no-memory although both groups fit.
     - False no-memory
     - A refusal in a moving group gives back every block of the command, including the other group's move, and places the refused group first when the allocation starts again. The refused bank is not marked when the other group held blocks in it.
     - Placement model case ``restart``, engine unit test ``move_lead_restart``, top-level test ``double_move_shared_bank``
     - Built. ``move_lead_restart`` places both groups with one restart led by the leaf group, on the bench's allocator model. ``double_move_shared_bank`` is not written. The model places the split with one restart.
   * - F7. The worst command was given as about 4,600 cycles plus 12,000 for further banks, but a split moving both groups of an IPv4 level-0 node can try 34 banks, each restart returns up to 11 blocks at up to 78 accesses each, and the no-memory rule repeats it all.
     - Understated figure
     - The bound is stated with both contexts, the restarts and the retry, and ``move_bitmap_group`` measures the worst move.
     - ``move_bitmap_group``
     - Written. It times one move of a bitmap node's internal group without a restart (509 cycles at 32 children in ``make test`` and 2,424 at 256 in ``make test-long``). The bound with restarts is not measured.
   * - F8. The model tried banks in an order the specification did not state, treated every removal as an end slice, so it never moved a leaf group on a split or restarted, and the engine's placement table had no row for the levels that a split of a skip re-creates.
     - Incomplete specification and model
     - The model follows the bank order of the specification, copies every removal that is not at the end of its array, frees old blocks after the command, and models restarts. The placement table has a row for re-created levels (gap 1, up to t minus the levels still skipped).
     - ``make placement``
     - Model done. The row for re-created levels had the wrong bounds and was replaced after the review of skip nodes (below). The model replays it for inserts, and the RTL waits for skip nodes.
   * - F9. ``capacity_hosts`` on the built rule got its first no-memory at route 30,258 of 65,536, where the model had placed every route. A level-1 bitmap node in bank 1 has its internal group of about 140 level-2 lists in bank 2 or 3, window 2 to 4, as four quarter arrays of 132 to 148 units (order 8). Leaf arrays of the level-1 nodes, which start at node stage + 2 and shrink as their leaves split into lists, share banks 2 to 4 with these groups and leave them in blocks of order 2 to 7 (bank 3: 74x2 86x3 71x4 107x5 92x6 4x7 and the reserve). No bank of the window can take the group's copy or a move of four order-8 arrays, while usable headroom, counted in blocks of order 6, stays at 3,500 to 7,400 units and banks 5 to 19 are 79 percent free. The model popped each free list at its lowest address, which keeps the high blocks of a bank whole. Popping the block pushed last, as the allocator does, with ranges cut from the high end and ready blocks held, it is refused at route 30,010 with the same free blocks by order.
     - False no-memory, capacity missed
     - An IPv6 node whose parent is a bitmap node places its first leaf array from node stage + 5, outside every bank its internal group's window reaches (node stage + 1 to + 4). The model pops free lists as the allocator does (``--list-heads``). Gaps of 3 and 4 were tried in a variant of the placement model and left out, because under ``--list-heads`` they still refuse some random host tables. Counting usable headroom in blocks of order 8 placed them with a gap of 4 as well. With a gap of 2 it refused the 4,096-VRF IPv4 table under ``--list-heads`` with skip nodes, which places in full otherwise, so we kept the rule that changes leaf placement alone.
     - ``make placement`` (five tables of random /128s, ``customers-ipv6`` and ``aggregates-ipv6`` under ``--list-heads`` in both formats, and the refusals with the old gap under ``--narrow-leaf-gap``), then ``capacity_hosts``
     - Modelled, not built. ``make placement`` places every required load in full, and under ``--list-heads`` all seven IPv6 loads in both formats. With the old gap all ten host replays are refused, between routes 29,206 and 47,457. ``capacity_hosts`` not run on the fix. Five random host tables were tried, and a sixth is refused (F12).
   * - F10. Replayed with ``--list-heads``, three other required loads are refused by groups with narrow windows: the 4,096-VRF IPv4 table at route 251,236 of 262,144 and case F3 at route 249,436 of 253,952 in the earlier formats (level-0 groups with a window of one bank), and the IPv6 pair load at route 54,386 of 65,536 with skip nodes (a level-7 group with a window of two banks).
     - Capacity missed, predicted by the model
     - None yet.
     - ``make placement``, which reports these replays without failing, then ``capacity_vrfs`` and ``capacity_ipv6_pairs``
     - Open
   * - F11. The members of the internal group of an IPv6 node N under a bitmap node are IPv6 nodes under a bitmap node too, so their leaf arrays also start five stages on. A group of level-2 nodes in stage 2 then had a window of 2 to 6, which holds N's own leaf bank (stage 6). In ``hosts-ipv6`` bank 6 held 928 units of level-2 nodes beside the level-1 leaf arrays, and a level-2 node there left its own group only bank 7 (5 level-3 groups with a window of one bank by default, and 7 to 35 per host table under ``--list-heads`` in the earlier formats). Leaf group moves used node stage + 1 to 19 and brought leaf arrays back into the internal window (80 moves in ``hosts-ipv6`` under ``--list-heads``).
     - Rule broken, a test that fails a correct design
     - The internal window of such a node stops at node stage + 4, and its leaf group moves within node stage + 5 to 19 (node stage + 1 to 19 when node stage + 5 is past 19).
     - ``make placement`` (level-2 and level-3 windows of the host tables in both formats under ``--list-heads``)
     - Specified and modelled, not built. ``make placement`` places every required load in full. Level-2 nodes of ``hosts-ipv6`` sit in banks 2 to 5, and no level-2 or level-3 group of the ten host replays has a window of one bank. In the IPv6 pair load 495 of 512 level-8 groups have a window of four banks (247 had five), and the load is still placed.
   * - F12. ``hosts-ipv6-15``, a sixth table of 65,536 random /128s, with skip nodes under ``--list-heads``. A level-1 internal group in bank 2 with a window of banks 2 and 3 cannot grow, while both banks are full and banks 4 to 6 are mostly free. In single runs of the model outside ``make placement``, ``hosts-ipv6-6`` to ``-14`` are placed in that format and ``-6`` to ``-15`` in the earlier formats, and with the gap of 2 all ten are refused with skip nodes, between routes 29,423 and 32,858.
     - Capacity missed, predicted by the model
     - None yet. The cause is the window of the level-1 group, bounded by its members' internal arrays at member stage + 2, and not the leaf arrays (the fix of F11 does not place it either).
     - ``make placement``, which reports this replay without failing
     - Placed in full once IPv6 skip targets under a bitmap node start at s+k+1 (F15). Refused at route 56,653 of 65,536 with the fix of F11 alone (56,507 before it).
   * - F13. The summary and windows tables of Capacity profiles still gave figures from before the gap of 5 (one-VRF IPv4 fullest bank 22,849 with 321 and 6 moves, 4,096 VRFs with 11 level-1 groups of one bank, ``hosts-ipv6`` level 2 in banks 2 to 4).
     - Stale figures
     - Both tables regenerated from ``make placement``.
     - ``make placement``
     - Specified and modelled, not built
   * - F14. For a node in stage 15 or later, node stage + 5 is past 19, so the preferred stage of its leaf array was capped at 20 and ``PLACE_EMPTY`` could take node stage + 1. A level-12 node in stage 15 under a level-11 bitmap node in stage 13 could then put its leaf array in stage 16, which caps the window of its holding group at 14 to 15.
     - Window narrower than the rule intends, levels 12 to 14 only
     - The preferred stage of a leaf array is the lower of node stage + g and 19.
     - ``make placement``
     - Specified and modelled, not built
   * - F15. ``window_full_ipv6`` worked through the skip rows. Each filler's level-1 node starts as a one-level skip node under the level-0 bitmap node, and its target goes to s+k, one stage after the skip. A split at the skip's first level leaves a list node N in the skip's place with the target as its list array, and the target's own list array sits one stage further on, so all 512 groups of N get a window of one bank and the test answers no-memory once that bank fills.
     - Refused insert with room
     - An IPv6 target above the last level prefers s+k+1 when the skip node's parent is a bitmap node, as the first array of a node under a bitmap node prefers two stages on, and falls back to s+k. Reviewed with concrete cases and the placement model, with three findings on stale figures and one sentence, all fixed.
     - ``window_full_ipv6`` once skip nodes are built, ``make placement``
     - Specified and modelled, not built, because skip nodes are not built

Skip nodes and 2-unit lists
---------------------------

The specification of skip nodes and 2-unit lists (node formats, walk stage, update engine and shape check) was reviewed before its RTL in the same way, with small programs that replay the cases. Every row below was fixed in the specification, and none of it is built yet. The review found no fault in the bit layouts, the lookup of a skip node, splits at every level, merges, the widening and narrowing rules, the reserve restore, root replacement or the density figures, and the decode estimate still waits for the synthesis of the built stage. The last row was found afterwards by the placement model, and its fix has not been reviewed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 30 20 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - IPv4, one VRF, only routes in 10.0.0.0/8, so X (the level-1 node for 10.0.0.0/9) sits below a level-0 skip. Insert 10.1.1.0/24, 10.1.2.0/24, 10.2.1.0/24, 10.2.2.0/24, then 10.33.1.0/24 to 10.33.5.0/24 (X's list array widens), then 10.64.1.0/24 to 10.77.1.0/24. X converts and every quarter took X's 4-unit flag, so quarter 0 held two small lists at 4 units on a fresh load, and the shape check would fail a correct design. Replaying ``bgp-ipv4-16k``, 79 of 191 conversions started from a 4-unit array and left 98 quarters with 222 small lists at 4 units, 444 units above the 15,859 of the canonical trie.
     - Unclear specification, density figure too low
     - A conversion from a 4-unit array reads it (at most 4 rows) and gives each quarter whose lists are all small a narrowing copy of its slice, at most four copies in the list's internal stage. A copy the bank cannot fit is left out, which never moves a group or causes no-memory.
     - Top-level test of this case with the shape check after every command, and ``density_bgp`` with the shape check after the load
     - Specified, not built
   * - The same X, loaded with the three small lists and the 14 leaves (X converts from a 2-unit array), then 10.33.3.0/24 to 10.33.5.0/24 (quarter 1 widens), then 10.74.1.0/24 to 10.77.1.0/24 deleted. The bitmap node stays in the gap with 13 entries, so H = 1 and E = 0, and the churned table is 8 units above the fresh one where the bound said exactly 12.
     - Unclear specification, a test that fails a correct design
     - The bound is 12 H + 2 E - 2 F units, where F counts the small lists in 2-unit quarters of bitmap nodes in the gap whose fresh list array is 4-unit, and E and F are defined per list.
     - ``churn_fresh_ipv4`` and ``churn_fresh_ipv6`` with H, E and F from the shape model, and a directed top-level test of this case
     - Specified, not built
   * - 10.1.2.0/24 and 10.1.2.128/25 give a level-0 skip (k = 2) in stage s and a 2-unit level-2 target T in stage t, with T's leaf array in stage u > t. Inserting 10.1.2.64/26 and 10.1.2.192/26 gives T a list child, so it must be rebuilt at 4 units, and no stage range was given for it. Under the chain-node rule T could land at or after u, and a lookup of 10.1.2.100 would return the /24 instead of the /26, or at s+1, which breaks s+k <= t. Asking for t alone would answer no-memory in a full bank.
     - Data corruption or false no-memory
     - One rule for every target rebuilt in a new block (widened, narrowed, converted or shrunk): its own stage first, then ``PLACE_EMPTY`` from s+k to the lowest of its level's limit and each child stage minus 1, and no-memory (or the fallback of a delete) only when that range refuses it.
     - Top-level test of this case with T's own bank full, lookups of 10.1.2.100 under traffic, and the same for a narrowed target and a shrunk bitmap target
     - Specified, not built. The second request now follows the rule of a new target (last row).
   * - Empty IPv6 VRF. Insert 2001:db8::1/128 and 2001:db8::2/128: the level-0 skip (k = 15) went to stage 0 and its target, by the chain-node row, to stage 1. Inserting 2001:db8:0:2::1/128 diverges at level 7, whose node then needed a stage from 7 to -7, so every later route diverging inside that skip got no-memory. The placement rows also gave the re-created node a lower bound of node stage + 1 and an upper bound one stage too high when a lower skip exists, and said nothing about where in s+k to its limit a target goes.
     - False no-memory
     - The placement tables now carry the skip's needs: a target in s+k to limit(L+k), preferring the later of s+k and limit(L+k) - 1 so the group holding the skip keeps its window, the re-created node in s+j to t-(k-j), and the lower skip in the new node's stage + 1 to t-(k-j-1). The chain-node rows no longer place anything below a skip.
     - Top-level test of this case, then a route diverging at every level of the skip, ``capacity_ipv6_pairs``, and ``make placement``
     - Specified, not built. The target preference and the policy of the lower skip were replaced after the review (last row).
   * - The text said that a split under a 2-unit list needs the last two rows of the insert table (widening and conversion), where it needs the leaf split row and the widening row. It said that a merge never needs memory, against the bitmap-node merge two paragraphs later, and the node-kind table still turned a bitmap node with one list or bitmap child into a list.
     - Unclear specification
     - The sentences name the right rows, only the merge of a list node is said to need no memory, and the node-kind table gives the merge once skip nodes are built.
     - Nothing to run. The text is corrected.
     - Specified, not built
   * - The pass rule of ``review_ipv6_pairs`` compared 6 units per pair for 32,768 pairs (196,608 units) with the 393,216 units of stages 8 to 19, a margin of two. The binding limit is level 8, whose 131,072 units of skip nodes may only use banks 8 to 12.
     - A check too weak to catch a capacity miss
     - The test projects each level and passes when the level-8 and level-7 nodes fit banks 8 to 12 less their reserves (158,720 units, 87.7 percent needed) and the level-15 nodes fit banks 15 to 19.
     - ``review_ipv6_pairs``
     - Specified, not built
   * - The IPv6 pair profile under the reviewed skip rows, replayed by the placement model after the review. The targets of the skip nodes above the pairs took the last stages of levels 3 and 5, so every level-8 skip node landed in bank 12 and every level-15 target in bank 19, exactly k stages after its skip. All 124 level-8 groups had a window of one bank, and the load was refused at route 15,858 of 65,536. Review case F6 was refused as well, and the dense levels of the customer and aggregate profiles lost most of their windows.
     - Capacity missed
     - A new target above the last level of its family is placed like the node N of a split, with ``PLACE_EARLY`` from s+k. A target at the last level goes to the latest admitting bank from limit(L+k) down to s+k and reserves nothing, because nothing is placed below it. S2 of a split is placed with ``PLACE_ROOM`` over N's stage + 1 to t-(k-j-1). A last-level target that widens or converts in a full bank moves within s+k to limit(L+k), and no-memory is answered only when no bank of that range can hold it.
     - ``make placement``, then ``capacity_ipv6_pairs``
     - Found by the placement model after the review. The changed rows were then reviewed in the same way, with the three findings below.
   * - ``capacity_ipv6_pairs`` loaded, then ::3, ::4 and ::5/128 inserted in every /64. ``PLACE_LATE`` had filled banks 18 and 19 with 2-unit level-15 targets, which reserve nothing. At pair 223 a target in bank 19 (its skip at level 8, k = 7, in stage 11) widens to 4 units. Bank 19 cannot fit it and the second request covers only banks 18 and 19, so the insert answered no-memory with banks 13 to 16 empty and a bank with room in the window of the group that holds the skip.
     - Refused insert with room (12,748 of 32,768 pairs in the placement model)
     - A refused second request of a rebuilt target leads a move of the group that holds its skip node, with ``PLACE_ROOM`` over that group's window limited to banks s' for which some bank from s'+k to limit(L+k) can hold the block. Reserving the size of last-level targets was ruled out, because the pair load is then refused at route 54,386.
     - ``make placement`` case ``pairs_widen``, which reports the refusals of the rule as built
     - Specified, not built. Listed as a known issue.
   * - VRF 7 holds 20.0.0.0/8 and 21.0.0.0/8 in a level-0 node R in stage 0. 20.1.2.0/24 and 20.1.3.0/24 put a level-1 skip (k = 1) into R's list array in stage 4, and its target went to stage 5 from s+k. R's internal window became stages 1 to 4. With banks 1 to 4 full, inserting 21.2.0.0/16 and 21.2.1.0/24 needed a new element in R's list array and answered no-memory, with banks 5 to 17 nearly empty.
     - Refused insert with room
     - An IPv4 target above the last level prefers the lower of s+4k and limit(L+k), the gap of its family per skipped level, and falls back to s+k. IPv6 targets keep s+k. With this rule the model places the case (the group moves to bank 6) and every required load and review case, and no level-1 group of the 4,096-VRF table is left with a window of one bank (11 before).
     - ``make placement`` case ``ipv4_early``, and a top-level test of the case once skip nodes are built
     - Specified and modelled, not built
   * - In an empty IPv6 VRF, 2001:db8::1/128 and ::2/128 give a level-0 skip (k = 15) and a 2-unit level-15 target T in stage 19 with no reservation. Inserting ::100/128 splits the skip at j = k-1, so T becomes the list array of N without any grant. Deleting ::2/128 then frees that array with the reservation of an IPv6 list array, 2 units, and bank 19's reserved count goes below zero. In the other direction, a merge makes a level-15 list granted with 2 units a target that frees with 0, and the count leaks.
     - Reserved count driven negative (an allocator error) or leaking into refused inserts
     - IPv6 list and bitmap arrays of level-15 nodes reserve nothing, like last-level targets, because nothing is placed below them and their windows run to stage 19. Every role a block can take then carries the same figure, and a free carries the reservation of its grant. The update engine and allocator sections now say so in one rule.
     - ``make placement`` (every required load still placed in full), and a top-level test of the split and merge with the reserved counts read at the end, once skip nodes are built
     - Specified and modelled, not built
