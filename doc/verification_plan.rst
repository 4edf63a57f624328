Verification plan
=================

We verify the block in C++ Verilator testbenches against one transaction-level reference model. The model is a plain binary trie per table in the canonical form of the reference documents, plus a record of every committed table version with the cycle in which it became visible. The model and the tests are written from ``interface.rst`` and the specification, and where they disagree with the RTL the specification decides which side is fixed. Expected values always come from the model or from an independent C++ implementation, never from the design.

Every run has these properties:

- assertions on (``--assert``), including the handshake, FIFO and invariant assertions of every module;
- random initial state in every flop and RAM (``--x-assign unique``, ``--x-initial unique`` and ``+verilator+rand+reset+2``), so nothing can rely on initial values;
- fixed seeds, so a failure replays exactly;
- backpressure, gaps, errors and resets under traffic, with an access in the first cycle after each reset.

A test fails when a check cannot run. Each test keeps counters for the events it is meant to reach, and a counter that stays at zero fails the run.

Top-level checks
----------------

The top-level harness checks these rules on every lookup and command, in every test:

- A lookup presented in cycle t has its result in cycle t+46, and the result equals the model's longest match over some version v with v(t) <= v <= v(t+46).
- The versions that successive lookups reflect never go backward.
- Each command gets exactly one completion, in command order, with the status and version that the model gives.
- After every commit the testbench reads the node banks, the result memory and the allocator state through the backdoor and audits them. Blocks reachable from the root table and free blocks never overlap, no block is lost, and no block freed since the last audit is reachable by a lookup still in flight.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 50 16

   * - Test
     - Level
     - What it shows
     - Status
   * - Lookup pipeline
     - Unit
     - Walk stages, root table and result stage on tables written through the backdoor in every node kind. Random keys against the model, latency of exactly 46 cycles for both families, prefixes at every relative length of every level.
     - Passes, three seeds
   * - Array copier and memories
     - Unit
     - Copies with an element inserted, removed or neither, in node banks and the result memory. Update port taken only in idle cycles, all columns of a granted write in one cycle, live neighbours in the same result rows left untouched.
     - Passes, four seeds
   * - Allocator
     - Unit
     - Buddy allocation with tail trimming, merge only of free heads of matching order, ready blocks, the reserve, and frees held for at least the pipeline latency, with every memory's sequencer behind its own port model. Includes the allocate A, B, C and free B, A sequence of the design review, a tail still returning when it is the only block that fits (bank and result memory), a free and an allocation in the same cycle, twenty memories freed while one bank is held busy, and an allocation at every point of a merge chain. The bank choice is checked against the model under every policy, with preferred stages, masks, covered requests, banks that only fit and reservations that grant, free, saturate and fall below zero.
     - Passes, three seeds
   * - Command path
     - Unit
     - Framing, decode and host-bit clearing against an independent decoder, every malformed kind, both queues full, random backpressure, reset in mid-command and a command in the first cycle after reset, TREADY held low until the sweep is done.
     - Passes, eight seeds
   * - Update engine
     - Unit
     - The engine alone with modelled memories, allocator and copier. After every command the whole memory image is decoded and compared with a reference prefix set, with random lookups against a brute-force longest match. Publication rules (fence, single commit write, spacing, deferred frees), refusal at every allocation of multi-allocation inserts, long bus stalls, every node-kind transition, 255 prefixes and 256 children in one node, and cycles per command.
     - Passes, 25 tests, none listed as a known failure
   * - Walk-through
     - Top
     - The table 0.0.0.0/0, 192.168.0.0/16, 192.168.1.0/24 and 192.168.1.128/25 of the Step-by-Step Example in "Understanding Routing Table Lookup Algorithm: Network Algorithm", loaded through the command port. Lookups of 192.168.1.200, 192.168.1.10 and 8.8.8.8 must return the /25, the /24 and the default route.
     - Passes (``walkthrough``)
   * - Default route
     - Top
     - Insert and delete of /0 in IPv4 and IPv6 tables, with and without other routes, and lookups that fall back to it.
     - Passes (``default_route``)
   * - Host routes and stride edges
     - Top
     - /32 and /128 routes, and prefixes one bit short of a stride boundary and one bit past it (/7, /9, /15, /17, /23, /25, /31 and the IPv6 equivalents).
     - Passes (``host_routes``, ``stride_edges``)
   * - Replace and absent delete
     - Top
     - A duplicate insert that replaces a next hop completes as replaced, and a delete of an absent prefix completes as not-found with the version unchanged.
     - Passes (``replace_absent``)
   * - Memory exhausted
     - Top
     - Fill the banks until an insert fails in mid-update. It completes as no-memory, the version does not advance, the table and the audit are unchanged, and every route can then be deleted without a failure. The same fill serves the register and completion status checks of a full memory (Registers and Completion statuses below).
     - Passes (``memory_exhausted``, with 4,128 of the routes deleted in CI and every route in ``make test-long``)
   * - Root replacement
     - Top
     - Lookups to a VRF in every cycle while its root pointer is replaced (leaf to node, node to leaf, first route, last route).
     - Passes (``root_replacement``)
   * - Design review cases
     - Top and unit
     - One test per row of the table in ``design_review.rst``, as named in its covering column. This includes both load orders of the placement case with banks pre-filled, commits to wide anchors while lookups hit other nodes of the same stage, two small result arrays sharing a row, and the fill-and-drain case of the reserve.
     - See ``design_review.rst``
   * - Random differential
     - Top
     - Random inserts, deletes and lookups over many VRFs in both families, with command gaps, completion backpressure, malformed commands and resets in mid-traffic. Tables are shaped random, evenly spread and in bursts. Each commit is followed by an audit, and a run with fewer audits than commits fails. The node-kind changes that the commands cause are counted by the shape model and logged.
     - Passes (``random_ipv4``, ``random_ipv6``, ``random_mixed``)
   * - Random shrinks
     - Top
     - Ten regions in both families and four VRFs grown past the grow threshold into bitmap nodes and deleted back below the shrink threshold, many times, with lookups in 74 to 100 percent of cycles, an audit after every commit and node kinds compared with the shape model every 100 commands. The run fails below 20 shrinks per family.
     - Passes (``random_shrink``), 29 IPv4 and 27 IPv6 shrinks
   * - Reset
     - Top
     - Reset in mid-traffic and during a commit, then a lookup, a command beat and an APB4 access in the first cycle after reset. Lookups return miss and TREADY rises within 4,096 cycles.
     - Passes (``reset_under_traffic``, ``first_cycle``)
   * - Latency and throughput
     - Top
     - A lookup in every cycle for the whole run, and every result exactly 46 cycles after its lookup.
     - Passes (``measure_latency``)
   * - Update rate
     - Top
     - The 16K BGP-like table loaded, then 2,000 single-prefix inserts and deletes with lookups at 297.6 Mpps (74.4 percent of cycles at 400 MHz). The clock stops when the allocator is quiet after the last completion, and the average must stay within 400 cycles per update.
     - Passes (``measure_updates``), 84.8 cycles per update
   * - Reclamation lag
     - Top
     - Every block that a commit unlinks is followed until it is on a free list or in a ready block, and its lag is checked against the 6,500-cycle bound of the allocator specification at 74.4 percent lookup load.
     - Passes (``reclaim_lag``), at most 518 cycles
   * - Density
     - Top
     - The team-generated 16K BGP-like IPv4 table loaded through the update path, counting every allocated block in the node banks and the result memory. The target is at most 16 bytes per prefix. The evenly spread table is reported beside it.
     - Passes (``density_bgp``), 11.09 bytes per prefix, and 13.19 for the evenly spread table (``density_even``)
   * - Node kinds
     - Top
     - One command at a time with lookups in 60 percent of cycles, and after each command the table's nodes compared with the shape model, kinds included (``node_transitions``). See Node kinds below.
     - Passes
   * - Churned against fresh
     - Top
     - A table churned back to its starting routes compared with the same routes loaded fresh after a reset, by the rule of the churned-table bound (``churn_fresh_ipv4``, ``churn_fresh_ipv6``). See Node kinds below.
     - Both pass. The full sizes were measured only before bitmap nodes were shrunk, and are listed as known failures until they are run again
   * - Churn
     - Top
     - After loads and churn, the node kinds in memory are compared with the trie that the specification gives for the same routes, a bitmap node of 13 to 16 entries being accepted in either kind (``churn_ipv4``, ``churn_ipv6``), and a bank filled with small lists is churned with lookups at 74.4 percent of cycles until it ends on its starting table (``churn_bank_full``, ``churn_bank_busy``). The free units of the result memory, and of the node banks in total, must return to their starting figures. Groups may move between banks in the churn, so the free units of each bank are only reported.
     - ``churn_ipv4``, ``churn_ipv6`` and ``churn_bank_busy`` pass. ``churn_bank_full`` fails because its fullest bank reaches 68.9 percent of the 85 percent it needs, and is listed as a known failure. Its churn passes, with 952 free units moved from bank 3 to bank 2.
   * - Returning block
     - Top
     - A bank is filled through the command port until its free space, with the ready blocks counted as free, holds no block of orders 6 to 9 and nothing above but the reserve block. A node in that bank keeps nine lists (36 units) in a block of order 6. Deleting a /24 of its middle region collapses the region into a leaf and copies the array down to order 5, and putting the /24 back needs order 6 again, which only the block that the delete freed can give. The delete and the insert are sent back to back, alone and at 74.4 percent lookup load, and must complete as deleted and inserted with the free space of the bank the same as before. The free space is read through the backdoor before the pair and after a rehearsal of each command alone, and the test fails when the state is not reached (``alloc_returning_tail_bank``). Note that a refusal which the engine retries once the allocator is idle also completes as inserted, so the test shows that the command is served but not whether the drain or the retry served it. The same case in the result memory, with a 33-entry result array, needs the memory filled by about 390,000 inserts and runs with ``make capacity`` (``alloc_returning_tail_result``).
     - ``alloc_returning_tail_bank`` passes. ``alloc_returning_tail_result`` has not been run.
   * - Free and allocation together
     - Top
     - A delete that frees a node's 40-unit list array and the result array of its region, then an insert that takes new blocks in the same bank and in the result memory. The insert is sent back to back and at 24 delays of 0 to 184 cycles after the delete completes, alone and at 74.4 percent lookup load, with the allocator quiet before each pair. Every insert must complete as inserted, and after settling the audit must pass and every free count must match its starting figure. At the commit of each insert the test finds the freed array on its way back, on the free lists or taken again, and it fails unless at least one insert took its block while the array was on its way back (``alloc_free_and_take``).
     - Passes
   * - Bank group churn
     - Top
     - The list arrays of level-2 nodes may use every bank from the stage after their level-1 node to the level-2 limit, and ``PLACE_EARLY`` fills the earliest of them first. Whole level-1 nodes of 16 regions bring that bank to the headroom of the policy, and small nodes opened early then grow in it to 90 percent. Then 20,000 inserts and deletes at 74.4 percent lookup load delete and restore /24s, which collapses regions into leaves and splits them again, and add and remove third /24s and new regions of the small nodes. No node passes 16 entries, and the run ends on the starting table. The first region of every node is never deleted, because a list group that empties opens again wherever the placement policy then points, which in a full bank is the next one. No command may complete with no-memory, and after settling the audit must pass and the free units of every memory must return to their starting figures (``alloc_churn_group``).
     - Passes, 20,000 commands with bank 2 at 90.2 percent. After the load that bank still has a block of order 11 and four of order 6 free, so no churn command comes near a refusal.
   * - Second review cases
     - Top
     - IPv6 /128 pairs below their own /64s, an early small table before a large one and /17 regions holding two prefixes, each measured at a size CI can run and projected to full size (``review_ipv6_pairs``, ``review_early_bank``, ``review_pair_density``), and the reserve broken by a small delete in a bank whose only large free block is the reserve (``review_reserve_restore``).
     - ``review_reserve_restore`` passes. ``review_early_bank`` passes since its projection follows moves (below). The other two fail and are listed as known failures
   * - Window of one bank, IPv4
     - Top
     - The bank fill below with 512 fillers and nothing else. Every filler also holds two /32s below the first /24 of its first region, which makes a level-3 list below that region's level-2 node. A list array that grows to 36 units once its bank holds only split tails must then move, and under a rule that puts the level-3 lists in the next bank its window is its own bank (``window_full_ipv4``).
     - Passes with the placement rule of the specification. On the rule it replaced it failed at insert 10,166 of 10,240, in the last round, with bank 2 holding about 13,000 free units in blocks of 4 to 16 units besides the reserve and every one of the 512 groups confined to bank 2.
   * - Window of one bank, IPv6
     - Top
     - The same load with the same prefixes in IPv6 (``window_full_ipv6``).
     - Passes. On the rule it replaced it failed the same way, first no-memory at insert 10,166
   * - Leaf and internal group moves, IPv4
     - Top
     - The bank fill with 19 leaf nodes of 32 leaves each as the nodes under test, which spreads their leaf arrays over banks 2 to 19 with two of them in the filled bank. The fillers have no children below their regions, so their list arrays may move when the last round does not fit. The last inserts add a 33rd leaf to every leaf node, which needs a block of 64 units (``move_groups_ipv4``).
     - Passes. 27 filler groups moved from bank 2 to bank 3 in the last round, and the leaf group of the first leaf node moved from bank 2 to bank 5. The second leaf node that the fill was meant to put in bank 2 went to bank 4.
   * - Leaf and internal group moves, IPv6
     - Top
     - The same with 8 leaves of 4 units each, growing to 9 (``move_groups_ipv6``).
     - Passes, with 26 filler groups moved and the first leaf node's leaf group moved from bank 2 to bank 5
   * - Conversion move, IPv4
     - Top
     - The node under test holds two level-2 bitmap nodes (32 units), a full level-2 list of 16 /24s and one more list, all in the filled bank. The 17th /24 of the full list converts it, so the node's bitmap array must grow to 48 units and its internal group must move (``move_removal_conversion_ipv4``, and ``move_conversion_ipv4`` on its own fill in ``make test-long``).
     - Both pass. In the shared fill the conversion node's internal group moved from bank 8 to bank 18.
   * - Conversion move, IPv6
     - Top
     - The same in IPv6 (``move_removal_conversion_ipv6``, and ``move_conversion_ipv6`` on its own fill in ``make test-long``).
     - Both pass. In the shared fill the conversion node's internal group moved from bank 3 to bank 6.
   * - Removal move, IPv4
     - Top
     - The node under test holds 34 leaves (34 units) in the filled bank and no lists. A second /24 in the region of its third leaf splits that leaf, and the removal copy of the leaf array (33 units) cannot stay in its bank, so the leaf group must move while the new list array is placed afresh (``move_removal_conversion_ipv4``, and ``move_removal_ipv4`` on its own fill in ``make test-long``).
     - Passes, with the leaf group moved from bank 2 to bank 4 and the new list array placed in bank 2
   * - Removal move, IPv6
     - Top
     - The same with 10 leaves of 4 units each, shrinking to 9 (``move_removal_conversion_ipv6``, and ``move_removal_ipv6`` on its own fill in ``make test-long``).
     - Passes, with the leaf group moved from bank 2 to bank 4 and the new list array placed in bank 2
   * - Double move, IPv4
     - Top
     - The node under test holds 34 leaves and 8 lists in one quarter, both groups in the filled bank. Splitting its third leaf grows the list array to 36 units and shrinks the leaf array to 33, so both groups must move in one command (``move_double_ipv4``).
     - Passes, both groups moving in one command. The rule it replaced moved one group per command and failed at insert 9,527, the removal copy refused in bank 2 after the internal group had moved.
   * - Double move, IPv6
     - Top
     - The same with 10 leaves of 4 units each (``move_double_ipv6``).
     - Passes. The rule it replaced failed the same way at insert 9,503
   * - Conversion refused at the parent's list array
     - Top
     - The node under test is an IPv6 level-1 list with ten regions and a full list in the middle of its list array (44 units), all in the filled bank, which keeps free blocks of 16 units and none of 64 or more outside its reserve. The 17th /24 of the full list takes a new 16-unit bitmap array there and then needs 40 units for the removal copy of the list array, so the parent's internal group must move (``move_conversion_parent_list``).
     - Fails and is listed as a known failure. The insert completes with no-memory, because the move after a refused list array is not built.
   * - Conversion refused at the new bitmap node's leaf array
     - Top
     - The node under test is an IPv6 level-1 list of 16 leaves in quarter 0, with its leaf array in the filled bank. A 17th leaf converts it, and the leaf array of quarter 0 of the new bitmap node (68 units) must move with its leaf group (``move_conversion_leaf``).
     - Fails and is listed as a known failure. The insert completes with no-memory, because the move after a refused leaf array of the new bitmap node is not built. An IPv4 variant of 17 one-unit leaves was only not admitted, and the design then kept the copy in the filled bank and completed the insert, so the test uses IPv6.
   * - Move of a bitmap node's internal group
     - Top
     - The node under test is an IPv4 level-1 bitmap node whose children are level-2 bitmap nodes in the filled bank, 32 of them in CI and 256 in ``make test-long``. Converting the last child needs a copy of a bitmap array that the bank does not admit, so the whole group moves. The command is timed from the cycle in which its last beat is taken to its completion, with lookups in 74.4 percent of cycles (``move_bitmap_group``).
     - Passes at 32 children, the group moving from bank 8 to bank 15 in 509 cycles with lookups in 74.5 percent of cycles. At 256 children (``make test-long``) it passes, the group moving from bank 8 to bank 6 in 2,424 cycles with lookups in 74.4 percent of cycles.
   * - Restart led by the refused group (review case F6)
     - Top
     - Not written. The case needs every bank of the leaf group's window except one unable to hold the group, which a fill through the command port cannot reach in the time of a test.
     - Not run
   * - Capacity
     - Top
     - 256K BGP-like IPv4 routes in one VRF and as 64 routes in each of 4,096 VRFs, both IPv6 profiles of the design review, 64K random /128 routes, 131,072 IPv4 and 32,768 IPv6 routes over 1,024 VRFs with lookups in 74.4 percent of cycles checked through the whole load (``route_tables.rst``), and full-size versions of the second review cases and churn tests, loaded through the update path by ``make capacity``.
     - On the placement rule as built, ``capacity_customers``, ``capacity_aggregates``, ``capacity_early_bank`` and ``capacity_second_vrf`` (a second table loaded after churn in the first) pass, and ``capacity_ipv4``, ``capacity_vrfs``, ``capacity_hosts`` and ``capacity_mixed`` fail (see the README). ``capacity_mixed`` checked 8,811,902 lookups against the model through its load. ``churn_fresh_ipv4_full`` and ``churn_fresh_ipv6_full`` pass (see Node kinds below). ``capacity_ipv6_pairs``, ``capacity_pair_density`` and the other full-size review and churn runs have not been run on this rule.
   * - Registers
     - Top and unit
     - Reset values, every access type, unmapped accesses, counters against the model's counts after a random run, atomic wide reads while counting, the free counts and low-water marks of an empty block from the end of the sweep until the allocator is idle, with and without lookups (``reg_free_after_reset``), and around each of 300 random commands (``reg_free_marks_updates``), the interrupt raised and cleared for each error source, reset in mid-traffic on every port and an access on every port in the first cycle after reset. The C header is checked against the RTL register package.
     - Passes (``reg_*`` tests and the register unit testbench)
   * - Completion statuses
     - Top and model
     - ``memory_exhausted`` reaches inserted and no-memory by filling memory, then sends a replace, a delete, the same delete again and a malformed command on the full memory. Each of the six statuses must be reached, and each CNT_CMD_* counter must equal the completions of its status as the harness decodes them. The internal-error status (code 6) cannot be reached through the ports. The harness decodes it by name and counts it as an unexpected status, which fails any test. ``model_selftest`` decodes every code of the status field and checks its name.
     - Passes (``memory_exhausted`` and ``model_selftest``)
   * - Stall counter without lookups
     - Top
     - 900 inserts, replaces and deletes with no lookup at all, clustered so that lists grow into bitmap nodes and arrays are copied, with completions taken at once so that deferred frees overlap the next command. With no lookup a held update request is performed in the next cycle, so CNT_UPD_STALL must read zero at every read during the run and after it. The run fails unless frees were seen queued while the engine held a command and another one waited (``stall_no_lookups``).
     - Passes (``stall_no_lookups``). The counter before the stall flags of the memories, which also counted engine waits for the copier and the allocator, failed it with 132 counts by cycle 24,629.
   * - Stall counter at full rate, root table
     - Top
     - Lookups in every cycle to empty tables, which read only the root table, while a /0 insert and then a /0 replace wait for the root entry (``stall_full_rate_root``). The checks are the same for the next two tests:

       - the command must not complete during the 3,000 cycles after its last beat, because the lookups never leave its memory idle;
       - once the counter has moved, two reads 150 cycles apart must differ by exactly the cycles between their setup phases, because the held request stays held until the lookups stop;
       - with lookups alone, before the command, the counter must not move;
       - the increase, read with the block quiet before and after, must be non-zero and at most the cycles from the command's last beat to its completion, because no update request exists before the command is taken or after its last answer, and the allocator is quiet around it.
     - Passes, with 2,999 cycles counted. The earlier counter, which counted only engine requests not yet taken by the arbiter, read 0 after 3,011 cycles of waiting.
   * - Stall counter at full rate, result memory
     - Top
     - A table holding 10.0.0.0/8, 11.0.0.0/8, 12.0.0.0/8 and 11.1.0.0/16, so that the /8s are list entries with result entries. Lookups in every cycle to 11.128.0.0/9 read the root table, one bank and the result memory, while two next-hop replaces of 11.0.0.0/8 wait (``stall_full_rate_result``). A third replace follows a delete of 12.0.0.0/8, with the load started as soon as the delete completes. The allocator's frees of the delete then wait in a memory that the lookups use while the replace waits for the root table, and the counter must still step by exactly one per cycle. STATUS.ALLOC_IDLE must be clear at the end of that window. The bound on the increase does not apply to this command, because the frees belong to the delete.
     - Passes, with 3,032 cycles counted for each of the first two replaces. The earlier counter read 0 over 3,050 cycles.
   * - Stall counter at partial load
     - Top
     - Lookups in bursts over 30 percent of cycles while 350 random commands run, in two phases read with the block quiet before and after. A lookup presented in cycle t reads the root table in t+1, stage s in t+3+2s and the result memory in t+44, and a cycle can be counted only when some lookup reads a memory in it. The increase over a phase is therefore at most the number of distinct cycles among those of the phase's lookups. In the first phase the lookups go to empty tables, which read only the root table, so the bound is the number of lookups. Each phase must count at least one cycle (``stall_partial_load``). In every stall test each read is also compared with the one before it. The counter never goes back and never rises by more than the cycles between the two setup phases, since it counts at most once per cycle and a fixed lag shifts both samples alike.
     - Passes, with 3,929 counted against a bound of 6,616 and 3,746 against 12,110. The earlier counter also stayed inside the bounds (124 and 61), so only the tests above tell the two definitions apart.
   * - Stall counter and reset
     - Top
     - A /0 insert waits under full-rate lookups, and a wide read with the halves of another counter read between its own halves must be non-zero. Reset then lands while the command waits. Both halves read zero in the first cycles after reset, full-rate lookups alone count nothing, and a new /0 insert counts from zero with the checks of the full-rate tests (``stall_reset``).
     - Passes. The earlier counter read 0 with the command waiting.

Early table projection
----------------------

``review_early_bank`` loads three small IPv6 tables and a small IPv4 table into fresh memory, then 8 /9 blocks of /24 quads (8,192 routes) into VRF 144, and projects the quad table to 128 blocks (131,072 routes). Because a group may move within its window, the projection is made per level and not per bank. The table's node units of each level are scaled by 16. The nodes of a level are confined to the narrowest window that an internal group of the level above has in memory, which runs from its node's stage + 1 to the lower of the level limit and the smallest child stage of its nodes - 1. Leaves are confined to banks l to 19. For every run of banks the test adds the units confined to it and the units the early tables hold there, and it fails when that exceeds the run's banks less one reserve block each. The projection counts whole banks and ignores split tails, so passing it is necessary and not sufficient. ``capacity_early_bank`` loads the full table.

On the current design the level-2 nodes of the quad table may use banks 2 to 18, the projected table needs 133,184 node units, and the tightest run is bank 1 alone with 2,120 units, so the test passes.

Bank fill
---------

The window and move tests (``dv/tests/move_tests.cpp``) fill the bank that takes the list arrays of level-1 nodes, and then send one insert that needs a large block for a group in that bank. Level-1 node n is the /9 of the top nine bits of n in VRF 180, or in VRF 181 from node 512 on. A region is a /17 below it that holds two /24s, which makes a level-2 list node, one 4-unit element of the node's list array. The top level has no backdoor write into the allocator's list heads and counts, so the bank is filled through the command port and its state is read through the backdoor. After reset the load runs in this order:

- the node under test, so that its first leaf array takes the lowest empty bank after its node and its first list array the earliest bank with headroom;
- 16 eaters of eight regions and 512 fillers of one region, whose list arrays open in the same bank;
- the fillers grow one region a round to nine regions, 36 units each in a block of 64, which is more than one bank holds besides its reserve;
- the eaters grow to nine regions while the bank of the node under test still has a free block of 64 units or more outside its reserve;
- the insert that needs a block of 64 units for a group of the node under test.

The removal and conversion moves of one family share a fill (``move_removal_conversion_ipv4``, ``move_removal_conversion_ipv6``). The removal node is set up first, so that its leaf array takes the lowest bank of its range while every bank is still empty. Sixteen leaves below the level-0 node then make it a bitmap node, and only after that does the conversion node open its list array. Under the placement rule an IPv6 level-1 group opens one stage after its node while the level-0 node is a list and two stages after it once that node is a bitmap node, so this puts the conversion node, the eaters and the fillers in the same bank as the removal node's leaves in both families. The test has 32 eaters, half of them for each last insert, because the removal move frees a block of 64 units in the bank. It fails unless the removal node's leaf group and the conversion node's internal group each leave the filled bank at their last insert. ``move_removal_*`` and ``move_conversion_*`` still run on their own fills in CI as well.

The conversion refusals and ``move_bitmap_group`` use the same fill with the same 32 eaters and the leaves below the level-0 node, set up before their node under test.

Lookups run in 25 percent of cycles while the fillers open and grow, and in 74.4 percent of cycles from their last round on, with every result checked against the model. Commands are kept four deep. The audit runs after the first region, after eight and nine regions, after the last insert and at the end, and every eighth route is probed at the end. A no-memory completion ends the test at once, after the path of the refused insert and the free blocks of every memory have been printed.

Each test logs the banks of the level-1 groups, the number of groups whose internal window is one bank, the groups that changed bank between audits, and the free blocks of the filled bank by order, so that the state a test aims at can be checked in its log. Outside the shared test the move counts are reported and not required, because a placement rule may leave these loads no reason to move. A run takes 9,500 to 10,240 inserts and 650,000 to 700,000 cycles, which was 150 to 220 seconds with two of these tests sharing the eight-core machine at a load average of about 12. The fill cannot be made much smaller, because every block of 64 units must hold part of an array and the arrays that grow past a power of two use a little over half of their blocks.

Node kinds
----------

The shape model (``dv/model/trie_shape.cpp``) gives the trie that the specification builds for a route set, and follows node kinds through the commands that commit. A new node takes the kind of a fresh load. A list becomes a bitmap node on its 17th entry. A bitmap node keeps its kind until a delete removes one of its own entries, and becomes a list only when that leaves it 12 entries or fewer. Nodes off the command's path never change. The testbench gives the model every command that completes as inserted, replaced or deleted, checks that the model and the reference model hold the same routes, and then compares every node and leaf of the table read through the backdoor with the model's, by path, kind, prefix count and child count.

``node_transitions`` runs these cases in both families, each in its own VRF (0, 4095 and 50 to 63):

- twenty prefixes of one node, grown from a leaf through a list into a bitmap node and deleted again, with the node at level 0 under the root entry, deeper under a chain from the root pointer, and deeper under a level-0 list;
- a node of 18 entries holding prefixes and leaf, list and bitmap children in all four quarters, taken into the gap by its own deletes, kept there over a collapse of a list child, a delete in its bitmap child and an insert, then shrunk to a list with children of every code, grown again and emptied in a random order;
- chains of single-entry lists collapsed into one leaf under the root pointer and under a level-0 list, an IPv6 chain parting at level 11, and 24 IPv4 host routes in one last-level node;
- with and without a /0 route, and after the last route of each VRF is deleted its root entry must have both pointers none and the /0 flag and next hop as the /0 route leaves them.

Lookups check every result against the reference model throughout, and every route is probed at the end.

The churned-table bound of the update engine specification is checked by ``churn_fresh_ipv4`` and ``churn_fresh_ipv6``. A table is loaded into VRF 130 and churned by random inserts and deletes that end on the starting routes with their own next hops, with lookups in 25 percent of cycles. Seven of every ten steps take a starting route out or add a new route from the same address blocks, and 15 of every 16 picks take the neighbour in prefix order of the previous pick, so whole nodes empty and fill. The churn must cause at least one list-to-bitmap change, one bitmap-to-list change and one bitmap node kept in the gap, as counted by the shape model. The block is then reset and the same routes are loaded into the same VRF. We compare after a reset rather than in a second VRF because in an earlier version of ``churn_fresh_ipv4_full`` the fresh load into VRF 131 of the churned memory completed with no-memory at its 13,928th route, with about 30,300 routes in memory. With H the number of bitmap nodes of 13 to 16 entries in the churned table, the test requires that:

- both tables match the shape model node by node, and H equals the model's count;
- leaves and result entries, counted in pairs, are equal;
- the churned table has H more bitmap nodes, H fewer lists and 12 H more node units, both by node kind and by the reachable blocks of the audit.

The IPv4 table is ``bgp-ipv4-16k``. The IPv6 table is the same table moved below 2001:db8::/32, so that IPv6 levels 4 to 7 hold the nodes of IPv4 levels 0 to 3 with 4-unit leaves. CI runs the first 4,096 routes of each in load order with 2,500 commands. The full sizes, 16,384 routes and 10,000 commands, run as ``churn_fresh_ipv4_full`` and ``churn_fresh_ipv6_full`` under ``make capacity``.

A run of the quarter sizes takes about 4 and 5 minutes and a run of the full sizes about 15 and 21 minutes, measured with two tests sharing a loaded eight-core machine. With bitmap shrink in the engine every size passes. These results were measured before group moves were built. Node units and result entries are those of the table's reachable blocks.

.. list-table::
   :header-rows: 1

   * - Test
     - Routes, commands
     - Bitmap to list in the churn
     - H
     - Bitmap nodes, churned and fresh
     - Node units, churned and fresh
     - Result entries
     - Result
   * - ``churn_fresh_ipv4`` (``make test``)
     - 4,096, 2,500
     - 5
     - 1
     - 21, 20
     - 6,076, 6,064
     - 2,822 in both
     - Passes
   * - ``churn_fresh_ipv6`` (``make test``)
     - 4,096, 2,500
     - 6
     - 3
     - 23, 20
     - 10,772, 10,736
     - 2,822 in both
     - Passes
   * - ``churn_fresh_ipv4_full`` (``make capacity``)
     - 16,384, 10,000
     - 28
     - 23
     - 214, 191
     - 17,841, 17,565
     - 15,118 in both
     - Passes, 276 units over, exactly the bound
   * - ``churn_fresh_ipv6_full`` (``make capacity``)
     - 16,384, 10,000
     - 25
     - 26
     - 217, 191
     - 25,420, 25,108
     - 15,118 in both
     - Passes, 312 units over, exactly the bound

``churn_fresh_ipv4`` passed on that design only because the two nodes that its churn shrank held 17 entries or more again when the churn ended.

Cover points
------------

Cover points are either ``PYS_COVER`` properties in the RTL or counters in a testbench that fail the run when they stay at zero.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Event
     - Status
   * - ``cmd_in.queue_full_c``
     - Command queue full, TREADY held low
     - Exists
   * - ``cmd_in.discard_c``
     - Missing TLAST, beats discarded up to the next TLAST
     - Exists
   * - Malformed kinds
     - Each of bad opcode, length over the family limit, early TLAST, missing TLAST and one-beat command
     - Exists (command path test)
   * - ``cpl_out.queue_full_c``
     - Completion queue full, engine held
     - Exists
   * - ``cpl_out.backpressure_c``
     - Completion valid with TREADY low
     - Exists
   * - Reset in mid-command
     - Reset while a command is partly transferred
     - Exists (command path test)
   * - Command after reset
     - A beat presented in the first cycle after reset and decoded correctly
     - Exists (command path test)
   * - Completion status
     - Each of inserted, replaced, deleted, not-found, no-memory and malformed at the top level
     - Exists (``memory_exhausted``)
   * - Node-kind transitions
     - Each change of the shape model in both families: none to leaf, leaf to list, list to bitmap, bitmap to list, list to leaf, a chain to one leaf, leaf to none, a bitmap node kept in the gap after its own delete and one kept over a delete below it
     - Exists (``node_transitions``)
   * - Lookup meets commit
     - A lookup reads the anchor in the cycle before and in the cycle after its commit
     - Planned
   * - Root replaced in flight
     - A lookup to a VRF is in flight while its root entry is rewritten
     - Planned
   * - Commit spacing
     - A commit waits for the 46-cycle spacing after the previous one
     - Planned
   * - Update stalled
     - The update port is refused because lookups use the memory
     - Exists (``stall_partial_load``)
   * - Memory exhausted in mid-update
     - An allocation fails after earlier blocks of the same command were taken
     - Planned
   * - Retry after reclamation
     - An allocation succeeds only after the reclamation queue drains
     - Planned
   * - Reserve used
     - A delete or next-hop change takes blocks from the reserve
     - Planned
   * - ``reclaim.full_c``
     - Reclamation queue full
     - Exists
   * - ``alloc_seq.merge_refused_c``
     - A buddy is not merged because its order differs
     - Exists
   * - ``copy.insert_cover_c``, ``copy.remove_cover_c``
     - Copy with an element inserted, and with one removed
     - Exists
   * - ``copy.ring_full_c``, ``copy.read_held_c``
     - Copier read ring full, copier read held off by lookups
     - Exists
   * - Deep matches
     - A hit at every IPv6 level from 0 to 15, and a leaf compare over 127 skipped bits
     - Planned

Proofs and mutants
------------------

``make formal`` proves ordering, exclusive grants and nothing lost or duplicated for the FIFO, the update arbiters, the reclamation queue, the command intake, the node bank and the root table, as ``formal.rst`` describes, and every property is also a concurrent assertion in simulation.

``make mutants`` runs ``dv/mutants/run.sh``. It applies each drawn one-line fault of ``dv/mutants/mutants.tsv`` to a copy of the RTL (with ``dv/mutants/apply.py``), builds that copy's unit testbench and runs its seeds. ``MUTANT_UNITS`` selects units and ``MUTANT_JOBS`` sets the number of mutants run at once, unless a parent ``make -j`` gives the job slots. The test column names the unit testbench and can add make settings of its run, such as the seed (``SEEDS=1``) or the test (``TESTS=walkthrough:11``) that kills the mutant. A row with no settings runs the whole unit test, as every listed survivor and proved mutant does. The mutants share a compiler cache and start in the order of the table, without waiting for each other. Each mutant gets one verdict:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - ``KILLED``
     - The unit test failed.
   * - ``EQUIVALENT``
     - The test passed and the mutant's eqy proof in ``formal/eqy`` passed (``formal.rst``).
   * - ``UNPROVED``
     - The test passed and the mutant's eqy proof failed or was undecided. This fails the run.
   * - ``SURVIVED``
     - The test passed and there is no proof. This fails the run unless the mutant is listed in ``dv/mutants/known_survivors.txt`` with its reason.
   * - ``WAIVED``
     - The test passed and the row carries a waiver.
   * - ``BUILD-ERROR``, ``LINE-GONE``, ``TIMEOUT``
     - The mutant could not be judged. This fails the run. A row that does not build or whose line is gone leaves the table.

Listed survivors and waived rows count together, and more than two of them fail the run.

The table is drawn by ``dv/mutants/draw.py`` from a named seed, and rows are only added. Its candidates skip comments, declarations, assertions, elaboration checks and check-only code. The register block's share was drawn after the rest with ``--seed regs-share --share regs``, which gives the unit its share of 30 among every unit's candidate lines. That share is two rows (M39 in control logic and M40 in data logic), and both are killed by the register unit test. M36 left the table when the bank choice of the allocator was rewritten for the placement counts, because its line is gone, so the table holds 31 rows.

The unit testbenches of the register block, the command path and the copier take named seeds, hashed to numbers as in the top-level test list. The lookup unit test still takes numbered seeds, because two of three named seeds missed one coverage bin each (``list child rank 3+`` and ``read stage 1``). Its table builder reaches those only by chance.

Line and branch coverage
------------------------

``make coverage`` runs outside CI. It builds the top-level simulator and the six unit testbenches again with Verilator line coverage (``--coverage-line``), which counts every statement block and every arm of an ``if`` or ``case``. Toggle coverage is not collected. The testbenches keep their own Verilator contexts and never write their counts, so a module in ``dv/coverage`` is bound to the top of every coverage build and its final block writes the counts into the folder named by ``PYS_COVERAGE_DIR``, one file per model. The unit Makefiles are read together with ``dv/coverage/unit.mk``, which adds these files and the coverage flag and leaves the unit's own flags as they are. The target then runs the unit testbenches and ``dv/tests/test_list.txt``, merges the counts with ``verilator_coverage``, annotates the sources and writes a table per RTL file with ``dv/coverage/summary.py``, together with the lines and branch arms that were never reached. Every run goes ahead after a failure, and the target fails at the end when a run, the merge or the summary failed, or when an RTL module has no counts at all.

The requirement is 90 percent of the lines and branches, with a reason for every exclusion. No exclusion is defined yet.

So far only the unit part of the target has been run, with one build job per unit, and the allocator's coverage build did not finish. The top-level list has not been run with coverage. ``pys_lpm_top.sv`` and the eleven allocator and reclamation files therefore have no figure, and the summary fails for them. The table gives every file that the other five unit testbenches reach below 100 percent. A line counts once, however many instances and builds reach it. The figures predate the move of the engine's path registers, allocation record and command state machine into ``pys_lpm_upd_path.sv``, ``pys_lpm_upd_blocks.sv`` and ``pys_lpm_upd_control.sv``, so the engine's row also counts the lines that now lie in those three files.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - File
     - Lines hit
     - Branch arms hit
     - Never reached
   * - ``pys_lpm_upd_engine.sv``
     - 210 of 210
     - 66 of 71
     - The wait arm of the root, node, leaf, collapse and move read states. In the engine testbench every read request is taken in its first cycle.
   * - ``pys_lpm_upd_plan.sv``
     - 439 of 448
     - 72 of 72
     - A delete whose node holds its single entry as a leaf, which frees the leaf and empties the path.
   * - ``pys_lpm_upd_steps.sv``
     - 91 of 94
     - 13 of 14
     - A conversion block placed after the block taken before it, and a build that starts with the copies of a shrink.
   * - ``pys_lpm_upd_move.sv``
     - 135 of 137
     - 61 of 63
     - The child code of a leaf slot, and a bitmap child whose internal stage lowers the smallest child stage of a moved internal group.
   * - ``pys_lpm_upd_shrink.sv``
     - 124 of 124
     - 28 of 29
     - The guard for a scan past 16 entries, which a shrink of at most 12 entries cannot reach.
   * - ``pys_lpm_upd_node_edit.sv``
     - 62 of 66
     - 40 of 40
     - The default arms of the four child-code cases, which no legal code reaches.
   * - ``pys_lpm_upd_arb.sv``
     - 73 of 76
     - 29 of 29
     - The result memory and root table arms of the request target function. Counted on the previous arbiter, and the shared bus row has not been through ``make coverage``.
   * - ``pys_lpm_copy.sv``
     - 228 of 231
     - 121 of 121
     - The arms of the element size shift for 16-unit and 4-unit elements.
   * - Every file with counts
     - 2,824 of 2,848 (99.2 percent)
     - 1,040 of 1,049 (99.1 percent)
     -
