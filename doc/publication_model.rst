Publication model
=================

Route changes are published by copy-on-write. The update engine builds new blocks in free memory, fences until every write has been performed, commits with one write to the anchor, and hands the replaced blocks to the reclamation queue, which frees them one pipeline latency after the commit. Lookups never wait, so this ordering is the only thing that keeps them correct. We checked it with two Murphi models in ``model/``, run by rumur before the commit, fence and reclamation RTL is written. ``make model`` generates, compiles and runs both, together with faulty variants that must fail.

Message model
-------------

``publish.m`` models the protocol as messages between the update engine, the memories and the allocator. Time advances in ticks, and inside a tick every enabled event can happen in any order.

- The memories hold one anchor, two child blocks in a node bank and two result arrays in the result memory. The anchor holds the child pointer and the result base.
- A write request is performed whenever the memory chooses, in any order with other writes and lookup reads, and answers the engine once performed.
- Commands are of three kinds, chosen freely for each of three commands: a rebuild (new child block and result array, fence, commit to the anchor, old blocks queued), an in-place anchor write (a /0 change in a root entry, for example) and an in-place result entry write (a next-hop change).
- Allocation takes a free block. When none is free it waits for the reclamation queue to drain, and fails with no-memory only if the queue is empty.
- Lookups are two readers. Each reads the anchor, then the child block, then the result, in separate events within a latency of two ticks. At most one lookup is issued per tick, and an older lookup performs each read before a younger one, as in the pipeline.
- A message that the receiving state does not expect is an assertion failure: an answer to a write that is not outstanding, a write to a block that the engine does not own, a commit answer outside the commit phase, a free of a block that is not queued.

Pipeline model
--------------

``pipeline.m`` advances the lookup pipeline one cycle per rule, with the same publication rules expressed as update port grants.

- The pipeline has five positions with a latency of five cycles: the anchor stage, the child stage, a walk stage that holds nothing, the best-match finish and the result stage. Each stage is one read cycle, because the decode cycle does not touch a bank.
- The anchor is two columns of its bank (column 0 the child pointer, column 1 the result base). The same bank holds a one-column leaf.
- In each cycle the input is no lookup, a lookup that reads only the leaf in column 0 and ends, or a tracked lookup that reads the anchor, the child block and the result.
- A stage's update port is granted only in a cycle in which no lookup reads that stage, and a granted write touches all its columns in that cycle. Writes to the child stage and the result stage are pending together and each is performed when its stage is free.
- A commit is performed no sooner than five cycles after the previous one. The reclamation stamp counts from the cycle in which the commit was performed, and a queued block is freed five cycles after it.
- The engine takes one phase step per cycle. It starts the next command in the cycle after a commit is performed, which is faster than the real engine and so shortens the gap between commits.
- There are no stalls and no bypasses, because the plan has none.

A freed block is marked as overwritten, since the allocator writes its free-list links into the head unit.

Properties
----------

Every word of memory carries the range of table versions for which it holds its present value. A lookup intersects the ranges of the words it read, and a commit that supersedes or unlinks a word closes its range for every lookup that read it.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - A lookup returns a result of exactly one version between its issue and its result
     - Assertion when the lookup leaves. The intersected range must contain a version between the version at issue and the version at the result
   * - A lookup overlaps at most one commit
     - Assertion when the lookup leaves
   * - Versions seen by successive lookups never go backward
     - Assertion when the lookup leaves. Each lookup takes the lowest version in its range that is not below the previous lookup's
   * - No block is freed or reused while a lookup that might read it is in flight
     - Invariant that every block an in-flight lookup holds a pointer to is live or queued, never free or being built
   * - Allocated blocks never overlap
     - Invariant that each block is free, owned by the engine, live or queued, and that the allocator state agrees with the engine, the anchor and the queue
   * - Every command completes
     - Liveness property that a state with all commands complete can be reached from every reachable state, and rumur's check for states with no successor

Covers confirm that the correct models reach the cases that matter: a lookup that spans a commit, a lookup that finishes on the old version, a freed block taken again, allocation waiting on reclamation and, in the pipeline model, an update write and a commit held off by lookups. A cover that is never hit fails the run.

Faulty variants
---------------

The constant ``FAULT`` selects a variant that breaks one rule of the plan. ``make model`` runs each variant and passes only if it produces a counterexample. The constant ``WINDOW`` removes the one-commit check so that the spacing fault runs on to the data error behind it.

.. list-table::
   :header-rows: 1

   * - Model
     - FAULT
     - Rule broken
     - Counterexample
   * - publish
     - 1
     - Commit spacing of one tick
     - A lookup overlaps two commits. With ``WINDOW`` cleared, a lookup reads the anchor, an anchor write and a result entry write commit, and the lookup then reads the new entry
   * - publish
     - 2
     - Free not deferred
     - A lookup reads the old anchor, the rebuild commits and the old child block is freed while the lookup still holds its pointer
   * - publish
     - 3
     - Commit without the write fence
     - The commit is performed before the child write, and a lookup reads the new anchor and then the unwritten child block
   * - pipeline
     - 1
     - Update port granted per column
     - A leaf lookup holds column 0 of the anchor stage, so only column 1 of the commit is written. The tracked lookup in the next cycle reads the new result base with the old child pointer and points at a result array that is not yet published
   * - pipeline
     - 2
     - Commit spacing of one cycle
     - A lookup overlaps two commits. With ``WINDOW`` cleared, a lookup reads the anchor, an anchor write commits, an entry write commits two cycles later and the lookup then reads the new entry
   * - pipeline
     - 3
     - Free not deferred
     - The old blocks are freed in the cycle after the commit while a lookup that read the old anchor is still two stages from the result
   * - pipeline
     - 4
     - Commit without the write fence
     - Lookups hold the child stage, so the child write waits while the anchor stage is free. The commit is performed first, and a lookup follows the new anchor into the unwritten child block

Results
-------

Times are wall clock on eight threads, as reported by ``make model``, which generates the C, compiles it with ``-O2 -mcx16`` and runs each variant with a limit of 300 seconds. The whole target takes about a minute, most of it compiling.

.. list-table::
   :header-rows: 1

   * - Run
     - State bits
     - States
     - Time
     - Result
   * - publish
     - 139
     - 376,615
     - 5 to 8 s
     - no error, liveness holds, every cover hit
   * - pipeline
     - 218
     - 127,114
     - 2 to 3 s
     - no error, liveness holds, every cover hit
   * - each faulty variant
     -
     - a few hundred to about 35,000
     - under 1 s
     - counterexample as listed above

The faulty runs stop at the first error on several threads, so their state counts vary from run to run.

What the models leave out
-------------------------

Both models finish well inside five minutes, so nothing was cut for run time. They leave out on purpose:

- more than one anchor, VRF or family, the root table and more than one lookup path;
- the update walk and its reads through the update ports, which do not change memory;
- the buddy allocator, its free lists, side RAMs, ready blocks and reserve (a block is simply free or not);
- arbitration of the shared update access bus among the engine, copier and allocator (each pending write waits only for its own stage);
- the real latency of 46 cycles and two cycles per walk stage, scaled to five cycles of one read each;
- command and completion queues, completion order, malformed commands and reset.

Findings and decisions
----------------------

These rules came out of the models and belong in the specification.

- Lookups must reach every memory in issue order. In the first message model the readers were free to overtake one another, and the versions seen went backward with every other rule in place. The pipeline has no stall or bypass, and none may be added on the lookup path.
- The one-commit window holds only with the bounds sampled as the interface states them. The first message model took the upper bound after the result cycle and found three versions in the window with commits exactly the latency apart. The bounds are ``table_version_o`` in the issue cycle and in the result cycle, so a commit performed in the result cycle lies outside the window.
- Commit spacing is exact for the window. In a one-off run of the pipeline model, not part of ``make model``, spacing of one cycle less than the latency broke it.
- Short spacing gives a wrong result only when an in-place write commits at a stage deeper than an earlier in-place commit on the same path. Two rebuilds through one anchor only break the window, and with two blocks per memory reclamation alone spaces them.
- The fence must wait for the answers of every write of the command, in every bank. A stage kept busy by lookups holds off its own writes while the anchor stage is free, so the commit can otherwise overtake them.
- A commit is performed in the cycle in which its whole anchor is written, which is one cycle because the grant is per stage. Spacing and the reclamation stamp count from that cycle.
- In another one-off run, freeing one cycle before the full latency still passed the pipeline model, because the anchor read and the last read of a lookup are at most four cycles apart and a free follows the reads of its own cycle. We keep the full latency, and a stamp taken one cycle late is harmless.
- A full reclamation queue holds off the engine's queue step and never drops a block.
- Every command completes only if lookups leave the stages it needs idle at some point. Under a lookup in every cycle through the anchor stage a commit waits indefinitely, which the plan accepts and counts as stalled cycles.

Test cases for the top-level testbench
--------------------------------------

Each counterexample becomes a directed test. Every test issues lookups in every cycle around the commits and checks each result against the reference model over the versions between ``table_version_o`` in the issue cycle and in the result cycle. The anchor-write assertion and the reclamation audit stay on.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - Torn anchor write (pipeline 1)
     - Load VRF 1 with the 17 routes 10.0.0.0/8 to 26.0.0.0/8 so that its level-0 node is a bitmap node, and steer placement (banks pre-filled) so that a lone IPv4 leaf of VRF 2 sits in the same stage. Insert 10.1.0.0/16 in VRF 1, which changes the node's child codes and quarter bases in different columns. Alternate lookups to the VRF 2 leaf and to 10.1.2.3 in VRF 1 in every cycle
     - Every lookup to 10.1.2.3 returns 10.0.0.0/8 before the commit and 10.1.0.0/16 after it, never a miss or another next hop. The anchor write completes in one cycle
   * - Shallow then deep in-place commit (pipeline 2, publish 1)
     - Load 10.0.0.0/8 with next hop 1 and 10.1.2.0/24, 10.1.3.0/24 and 10.1.4.0/24 with next hops 2, 3 and 4, and no /0 route, so that both deletes rewrite their node in place. Delete 10.0.0.0/8 and then 10.1.2.0/24 back to back, with lookups to 10.1.2.5 in every cycle
     - Results go from 10.1.2.0/24 (next hop 2) to miss and never return 10.0.0.0/8. ``table_version_o`` steps are at least 46 cycles apart, and no lookup's window holds more than two versions
   * - Back-to-back next-hop changes (publish 1)
     - Insert 10.1.2.0/24 three times with next hops 1, 2 and 3, and look up 10.1.2.5 in every cycle
     - Each result is the next hop of a version in its window, at most two versions per window, and the sequence of next hops never steps back
   * - Freed block under a lookup (pipeline 3, publish 2)
     - Fill the result memory so that one block of the needed size is free. Insert a prefix that copies a result array, then immediately insert another that needs the same size, with lookups in every cycle through the old array
     - Lookups return the old or new next hops only. The audit finds no block freed sooner than 46 cycles after the commit that unlinked it, and the second insert completes once the first array is reclaimed
   * - Commit overtaking a write (pipeline 4, publish 3)
     - Insert a prefix whose new child node lands in a stage kept busy by lookups of other keys in every cycle, while the anchor's stage is idle. Then lower the lookup rate so the write can be granted
     - The commit is performed only after the child write, and every lookup through the new anchor returns the new route
   * - Lookup order (message model, first run)
     - Replace the next hop of 10.1.2.0/24 while looking up 10.1.2.5 in every cycle
     - The next hops returned change once from the old value to the new one and never go back
