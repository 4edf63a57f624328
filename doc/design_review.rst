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
     - Capacity run of 256K BGP-like IPv4 routes
     - Not built yet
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
     - Density run on the BGP-like 16K table with the evenly spread table beside it
     - Not built yet
   * - With 18 stages each IPv6 level had three banks, too few for 8,192 customer /56s with eight /64s each or 64K /48s eight to a /41.
     - IPv6 capacity missed
     - 20 stages, so each IPv6 level has five banks, and 16-entry lists.
     - IPv6 capacity runs of both profiles
     - Not built yet
   * - A /128 below a level-0 node needs 119 skipped bits, more than a 128-bit leaf holds, so chains of single-entry lists filled three banks.
     - IPv6 capacity missed
     - 256-bit IPv6 leaves that hold the whole prefix.
     - Top-level test ``review_deep_host``, capacity run of 64K random /128s
     - Directed test passes, capacity run not built yet
   * - 32,768 IPv6 /64 regions, each holding two /128 hosts that first differ at bit 126, need a list node at each of levels 8 to 15 per pair, about 8 MiB against 3 MiB of banks those levels may use.
     - IPv6 capacity missed
     - None yet. A skip node that lets an internal node stand for a run of single-child levels would fix it.
     - IPv6 capacity run of this profile
     - Open, in the known-issues list
   * - An early small table puts a level-0 node in the emptiest bank (16), which confines a later large IPv4 table's levels 1 to 3 to banks 17 to 19 and fails at about 32K routes.
     - IPv4 capacity missed
     - Internal nodes take the earliest legal bank with at least 4,096 free units, and only leaves take the emptiest bank. A copy refused in its full bank moves the node's whole group: a leaf group to any bank after the node, an internal group to a bank between the node and its old bank.
     - Engine unit test ``copy_move`` (both groups), capacity run after an early small table
     - Placement fixed. Moving is specified and not built, so ``copy_move`` fails and is listed as a known failure. The capacity run is not built yet.
   * - With memory full apart from the reserve, a small delete takes one pair from the reserve and the old pairs are freed elsewhere, so the next large delete finds no block of the reserve's size and fails.
     - Control-plane lockup
     - The allocator flags a block granted only through the reserve. After such a delete the engine keeps the old block, waits out the commit spacing, copies the new array back into it, rewrites the anchor without a new version and frees the reserve block, all before the next command.
     - Directed test of the sequence with the result memory full apart from the reserve
     - Specified, not built. The test needs the allocator flag and is not written yet.
   * - 8,192 /17 regions holding two /24s each cost a 32-byte list and two results per pair, 18.5 bytes per prefix against a target of 16.
     - Density missed for clustered pairs
     - None yet. A 2-unit list for up to four entries would bring such pairs to about 10.5 bytes per prefix.
     - Density run of this profile beside the BGP-like table
     - Open, in the known-issues list
