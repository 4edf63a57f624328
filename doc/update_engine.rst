Update engine
=============

The update engine applies one route command at a time. It walks the table through the update access bus, decides what has to change, takes the blocks it needs from the allocator, builds every new node and array in those blocks, waits until all of them are written, and publishes the change with one write to the anchor. The blocks that the commit unlinks go to the reclamation queue and the completion carries the new table version. A lookup therefore sees the table before the command or after it, never a mix.

The engine is ``pys_lpm_upd_engine``. It holds the command state machine with the command, plan and walk records, and is built from the units below. The path unit holds the registers filled along the walk and contains the walk unit, with its node decoders, and the plan unit, with the kind unit. The blocks unit holds the allocator handshake and the record of the blocks a command has taken. The apply unit contains the step order, the shrink unit, the move unit and the build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Job
   * - ``pys_lpm_upd_path``
     - The registers filled along the walk (parent pointer, node facts, path pointers, key position and stored leaf) and the checks that end a walk as an internal error
   * - ``pys_lpm_upd_walk``
     - The node, parent and leaf rows read by the walk, with the decoders that work on them
   * - ``pys_lpm_upd_node_info``
     - Facts about one node around the command's prefix position and child index: presence, ranks, counts and bases per child code
   * - ``pys_lpm_upd_plan``
     - The case decision from the root entry, a node or a leaf, registered as a plan
   * - ``pys_lpm_upd_kind``
     - The array edits, anchor and frees of a node kind change: a full list that becomes a bitmap node, or a bitmap node that becomes a list
   * - ``pys_lpm_upd_shrink``
     - The list, quarter copies, per-code arrays and frees of a bitmap node that a delete turns back into a list
   * - ``pys_lpm_upd_move``
     - The range, requests, copies, new bases and frees of a group that moves because its bank is full
   * - ``pys_lpm_upd_split``
     - Comparison of a stored leaf with the new prefix and layout of the node where they part
   * - ``pys_lpm_upd_list_conv``
     - A full list node turned into a bitmap node over the same child arrays
   * - ``pys_lpm_upd_node_edit``
     - A list or bitmap node with one entry changed and new array bases
   * - ``pys_lpm_upd_build``
     - The data of every build write, copy request and commit write
   * - ``pys_lpm_upd_apply``
     - The units that turn a captured plan into allocation requests, build writes and copies, and the commit write
   * - ``pys_lpm_upd_steps``
     - The order of the allocation and build steps of a plan, and the request of each allocation
   * - ``pys_lpm_upd_blocks``
     - The allocator handshake, the step and chain index, the log of blocks taken and the pointers kept for the build
   * - ``pys_lpm_upd_access``
     - Bus and copy requests, the write fence, commit spacing and the table version
   * - ``pys_lpm_upd_finish``
     - The completion, the frees after a commit and the return of blocks after a refusal
   * - ``pys_lpm_upd_restore``
     - The copy back, anchor rewrite, frees and wait for idle after a delete that used the reserve
   * - ``pys_lpm_upd_pkg``
     - The plan, walk and fact records and the request helpers shared by these modules

Ports
-----

Every channel is a valid and ready handshake in which a request holds its value until it is taken. The structs are those of ``pys_lpm_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Meaning
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in/out
     - Decoded command (``cmd_t``). Ready only while the engine is idle, and low in reset and in the first cycle after it.
   * - ``cpl_valid_o``, ``cpl_ready_i``, ``cpl_o``
     - out/in
     - Completion (``cpl_t``), one per command in command order. A full completion queue holds the engine.
   * - ``bus_req_valid_o``, ``bus_req_ready_i``, ``bus_req_o``
     - out/in
     - Update access bus request with source ``UpdSrcEngine``
   * - ``bus_rsp_valid_i``, ``bus_rsp_i``
     - in
     - Bus answer, one or more cycles after the request was taken. A write's answer means it has been performed. Answers with another source are ignored.
   * - ``alloc_valid_o``, ``alloc_ready_i``, ``alloc_req_o``
     - out/in
     - Allocation request (``alloc_req_t``). At most one is outstanding.
   * - ``alloc_rsp_valid_i``, ``alloc_rsp_i``
     - in
     - Allocation answer (``alloc_rsp_t``)
   * - ``free_valid_o``, ``free_ready_i``, ``free_req_o``
     - out/in
     - Free request (``free_req_t``), deferred for blocks unlinked by a commit
   * - ``alloc_idle_i``
     - in
     - The allocator has nothing pending and its reclamation queue is empty
   * - ``copy_valid_o``, ``copy_ready_i``, ``copy_req_o``
     - out/in
     - Array copy request (``copy_req_t``)
   * - ``copy_done_i``
     - in
     - Pulse when every write of a copy has been performed
   * - ``version_o``
     - out
     - Table version, the number of commits since reset
   * - ``busy_o``
     - out
     - A command, a completion or a free is in progress
   * - ``commit_o``
     - out
     - Pulse in the cycle in which the answer of the commit write arrives
   * - ``cpl_event_o``
     - out
     - Pulse in the cycle in which a completion is taken, with its status on ``cpl_o``
   * - ``stall_o``
     - out
     - A bus request is held and not taken, for any reason. Only the unit testbench reads it, and CNT_UPD_STALL is counted at the memories.
   * - ``error_o``
     - out
     - Pulse for each internal error (see Internal errors)

Command flow
------------

A command goes through these phases. Only the walk and the commit touch live memory, and the walk only reads it.

#. Take the command. A malformed command completes at once with status malformed.
#. Read the root entry of {family, VRF}. A /0 command is decided here. Otherwise follow the root pointer chosen by key bit 0.
#. Read each node on the key's path. A node arrives in one cycle, its facts are registered in the next and the decision is taken in the third. The path buffer keeps the pointer of the node at each level and whether it holds a single entry, and the engine keeps the current node and its parent in full.
#. Register the plan: the case, the status, up to three array edits (an array that gains an element, an array of a converted node, an array that loses an element), the chain length of a split and the blocks to free after the commit.
#. Take every block from the allocator, one request at a time. A stage range may start after the stage of the block taken just before, which is how a chain of new nodes is placed top down. When an insert's request for a copied array is refused in the bank of its group, the group may move (see Moving a copied array).
#. Build. Chain nodes, the leaf and result arrays of a split node and single elements are written directly on the bus, back to back. Arrays with existing elements go to the copier with one element inserted or removed.
#. Fence. The commit waits until every build write has been answered and every copy has signalled done.
#. Commit with one write to the anchor, taken no sooner than 46 cycles after the previous commit. The commit counts from the cycle in which the answer of that write arrives, and the version increments in the next cycle.
#. Push the completion with the new version and free the unlinked blocks, deferred. The next command is taken when both are done.

A command that writes nothing (not-found, malformed, no-memory) skips the allocation, build and commit phases and completes with the current version.

Anchor and copy-on-write
------------------------

The anchor is the highest node whose contents change. It is overwritten in place by exactly one bus write, which is the commit: one node row with the column mask of the node, one root entry, or one result lane. Every other change is built in newly allocated blocks that no lookup can reach until the commit, so the build order does not matter. Arrays with existing elements are never edited in place. They are copied to a new block with the edit applied, and the anchor's base moves to the copy.

Because the anchor is rewritten by a single write that touches all of its columns in one cycle, a lookup reads either the old anchor with the old arrays or the new anchor with the new arrays. The old arrays stay intact until one pipeline latency after the commit, when the reclamation queue frees them.

Update cases
------------

The walk descends from the root pointer. At a node of level L, a prefix of length p <= 8L+8 is internal to the node at position ``prefix_pos(key_byte(L), p-8L-1)``. Otherwise the walk follows the child at index ``key_byte(L)``. A leaf ends the walk and is compared whole.

.. list-table:: Inserts
   :header-rows: 1
   :widths: 22 48 14 16

   * - Case
     - Change
     - Anchor
     - Status
   * - /0 route
     - Root entry with the /0 flag and next hop set
     - Root entry
     - inserted or replaced
   * - Empty root pointer
     - Standalone leaf holding the whole prefix
     - Root entry
     - inserted
   * - Internal prefix present
     - Its result entry rewritten with the new next hop
     - Result lane
     - replaced
   * - Internal prefix absent, node has room
     - New result array with the next hop inserted at its rank. The node gets the bit or list entry and the new result base.
     - Node
     - inserted
   * - Child slot empty, node has room
     - New leaf inserted in the node's leaf array for that quarter (a copy). The node gets the leaf code and the new base.
     - Node
     - inserted
   * - New entry, list node full
     - The list becomes a bitmap node B with the new prefix or leaf. B is inserted in the parent's bitmap array and the list leaves the parent's list array, both copied.
     - Parent, or root entry at level 0
     - inserted
   * - Leaf with the same prefix
     - The leaf rewritten with the new next hop
     - Leaf
     - replaced
   * - Leaf with another prefix
     - A chain of new list nodes, one per level, down to the level where the two prefixes part. The old leaf leaves the node's leaf array and the top of the chain enters its list array, both copied.
     - Node, or root entry under a root pointer
     - inserted

A node has room when it is a bitmap node or a list with fewer than 16 entries.

.. list-table:: Deletes
   :header-rows: 1
   :widths: 22 48 14 16

   * - Case
     - Change
     - Anchor
     - Status
   * - /0 route present
     - Root entry with the /0 flag and next hop cleared
     - Root entry
     - deleted
   * - Internal prefix, node keeps other entries
     - New result array without it, or none when it was the last prefix. The node loses the bit or list entry.
     - Node
     - deleted
   * - Leaf, node keeps other entries
     - New leaf array without it, or none when it was the last leaf in the array
     - Node
     - deleted
   * - Leaf under a root pointer
     - Root pointer set to none
     - Root entry
     - deleted
   * - Node empties
     - The child on the path is removed from the deepest node above it that keeps other entries. When every node on the path empties, the root pointer is set to none.
     - That node, or root entry
     - deleted
   * - Node keeps one prefix or one leaf child
     - The node and the single-entry nodes above it become one leaf (collapse, below)
     - Deepest node above with more than one entry, or root entry
     - deleted
   * - Bitmap node keeps 12 entries or fewer
     - The node is rebuilt as a list (shrink, below)
     - Parent, or root entry at level 0
     - deleted
   * - Prefix absent
     - Nothing
     - None
     - not-found

When the element to remove sits at either end of a node array, the shorter array is a slice of the old block, so no block is taken and nothing is copied. The anchor's base moves to the slice and only the removed element is freed. A result array shrinks the same way when the last entry is removed. Because result blocks are counted in pairs, that entry is freed only when it had a pair of its own, and otherwise stays with the array until the whole array is freed. A removal from the middle of an array takes a new block and a copy. This applies to every array that loses an element, including the parent's list array in a conversion and the node's leaf array in a split, and it lets most deletes run without any allocation.

In the emptied case the engine finds the anchor level from the single-entry flags of the path buffer, reads that node again and plans the removal of its child at the key byte of its level.

Conversion of a full list
~~~~~~~~~~~~~~~~~~~~~~~~~

The bitmap node B takes the list's prefixes, child codes, stages and result base. The per-quarter bases of B point into the list's existing arrays, at the first element of the quarter, because each per-code array is sorted by index and so each quarter is a contiguous slice. No child is copied. The new prefix or leaf is then added to B like any other insert: a new result array, or a new leaf array for the quarter of the new child, copied from the slice with the leaf inserted. The replaced result array or leaf slice is freed deferred, and later replacements of other quarters free their own slices.

Under a parent node, B is placed in the parent's bitmap array in the parent's internal stage, or in the stage to which that group moves when the stage is full (see Moving a copied array). At level 0, B is a standalone block placed early in stages 0 to the level-0 limit, and never at or after a stage that holds the list's children.

Split of a leaf
~~~~~~~~~~~~~~~

Let Q be the stored leaf and P the new prefix, and let m be the smallest of the two lengths and the index of the first bit in which they differ. The chain runs from the level below the node (level 0 under a root pointer) to the split level ``max(start, (m-1) >> 3)``. Every node above the split level holds one list child at the shared key byte. At the split level each of Q and P is an internal prefix when its length is at most 8l+8 and a leaf child at its key byte otherwise. The two never collide there. Internal prefixes get a result array of one or two entries in position order, and leaf children a leaf array of one or two leaves in index order. Both arrays are written by one bus write each, because an allocation of two entries or of up to eight units never straddles a row.

Shrink on delete
----------------

Deletes undo what inserts built, so that a table reached through any mix of inserts and deletes has the node kinds of the same table loaded fresh. The entries of a node are its prefixes and its children together.

.. list-table:: Node kind thresholds
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Result
   * - Insert into a list holding 16 entries
     - The list becomes a bitmap node (conversion, above)
   * - Delete leaves a node with one entry, a prefix or a leaf child
     - Collapse into a leaf
   * - Delete leaves a bitmap node with 2 to 12 entries, or with one list or bitmap child
     - The bitmap node becomes a list
   * - Delete leaves a bitmap node with 13 to 16 entries
     - It stays a bitmap node

The gap between 17 (grow) and 12 (shrink) means a route inserted and deleted again at the boundary never rebuilds a node. A bitmap node is rebuilt as a list only after five deletes from it.

Collapse into a leaf
~~~~~~~~~~~~~~~~~~~~

Let N be the node that lost the entry and R its one remaining route. Every route that a node can hold fits a leaf of its family, so R always collapses. Let A be the deepest node above N that holds more than one entry, found from the single-entry flags of the path buffer as in the emptied case. The nodes from A's child on the key's path down to N each hold exactly one entry, which is the next node of that chain. They are all replaced by one leaf holding R.

- R is an internal prefix of N at bitmap position p, with r the relative length (2^r <= p < 2^(r+1)): the leaf takes key bits 0 to 8L from the command's key, which every route in N shares, followed by the r bits of p - 2^r, with every later bit zero. Its length is 8L+1+r and its next hop is read from N's result array. The deleted route's own bits below bit 8L are never used.
- R is a leaf child of N: the engine reads that leaf and copies it unchanged.
- Under A, the leaf is inserted in A's leaf array for the key byte of A's level, and the top of the chain leaves A's list or bitmap array. The child code of A at that index changes to leaf. A's leaf array is placed like any other (first leaf array of A, or A's leaf stage). Anchor A.
- When no such A exists, the root pointer is set to a standalone leaf holding R, placed like any standalone leaf. Anchor the root entry.

The frees after the commit, all deferred, are listed under Freeing. The extra read costs one bus access on the command, and reading A again costs another.

A collapse that was left out for lack of memory leaves N with one entry. A later delete of that entry empties N, and the emptied case applies as written, with its own frees. Its anchor is not collapsed or shrunk in the same command.

Only list nodes collapse (``pys_lpm_upd_collapse`` builds the leaf). A list N with exactly two entries before the delete is recognised from its facts, which carry the two entries of such a list. The engine then reads R (state ``StCollapseRead``), finds A, reads A again in the mode of an emptied path and plans ``PlanCollapse``: A's leaf array gains the leaf at the rank of the key byte and its list or bitmap array loses the chain, with the same end-slice rule as any removal. When every node above N holds one entry, the root pointer gets a standalone leaf. A refused collapse block sends the engine through ``StFailFree`` and ``StFailIdle`` once with the collapse still allowed (``shrink_retried_q``), and then through a walk with ``no_shrink_q`` set.

Bitmap node back to a list
~~~~~~~~~~~~~~~~~~~~~~~~~~

The list L takes the bitmap node's remaining prefixes and children, its result base after the delete and its two child stages. Each per-code child array of L is the concatenation, in index order, of that code's quarter arrays of the bitmap node, without the deleted child. It is built in one new block per code in the stage of its group by one copy per quarter with no edit, and one copy with a removal for the quarter that lost the child. The result array is the one the plain delete would build.

L replaces the bitmap node in the parent's arrays: L is inserted in the parent's list array and the bitmap node leaves the parent's bitmap array, both copied in the parent's internal stage, with the parent as anchor. The bitmap array follows the end-slice rule like any removal. At level 0 L is a standalone block placed with ``PLACE_EARLY`` in stages 0 to the level-0 limit and before the stage of each group that held children before the delete, and the root entry is the anchor. A group emptied by the delete still bounds the range, which keeps the rule the same as for a conversion and costs at most a few banks of choice. The frees are listed under Freeing.

The engine plans a shrink when the delete of a prefix or of a leaf child of a bitmap node leaves it within the thresholds above (``PlanShrink``). The node facts carry the entry count of the node for this check. The plan holds the edit of the parent's list array (or the standalone block at level 0), the removal from the parent's bitmap array and, for a prefix, the new result array. ``pys_lpm_upd_shrink`` then scans the bitmap node, one entry per cycle in position order and then in index order, into the entries of L and a count of children per code and quarter. The scan takes at most 13 cycles, and the first block is requested when it ends. The blocks are taken in this order: the parent's list array or the standalone block, the result array, the parent's bitmap array, then one array per code that keeps children (leaf, list, bitmap). The build copies the result array without the prefix, writes L into the parent's list array, copies the parent's bitmap array without the node and copies each quarter array that keeps children to its place in the array of its code. The commit rewrites the parent with the list code at the key byte, the new list base and the new bitmap base. At level 0 the commit writes the root pointer with the list code.

Memory for a shrink
~~~~~~~~~~~~~~~~~~~

A collapse or a shrink is part of its delete: one command, one commit, fenced and spaced like any other. Its blocks are requested with ``reserve_ok`` clear, so a shrink never uses the reserve, and a refused request never moves a group. When one of them is refused, the engine frees what it took for the command (not deferred), waits for ``alloc_idle_i`` and walks the command once more from the root entry with the shrink still allowed. When a request is refused again, the engine frees what it took, walks the command again with shrinks turned off and performs the plain delete, which follows the normal allocation and retry rules. A shrink is therefore never the reason for a no-memory status, and it is left out only when memory was short with the allocator idle.

A node left as it was keeps its kind until a later delete removes one of its own entries, which applies the thresholds again. Deletes below it and inserts into it do not shrink it.

Churned tables
~~~~~~~~~~~~~~

Take a table reached through any sequence of commands in which no shrink was left out for lack of memory and no command got no-memory, and the same routes loaded fresh by inserts alone. The two tables have the same nodes, leaves and result entries (counted in pairs). The only difference allowed is a node holding 13 to 16 entries that is a bitmap node in the churned table and a list in the fresh one. With H such nodes in the churned table:

- leaves and result pairs are equal;
- bitmap nodes are H more and list nodes H fewer;
- node memory is 12 H units (96 H bytes) more.

A fresh load is not affected by the gap, because it only grows nodes.

Placement
---------

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Block
     - Policy
     - Stages
   * - A node's first leaf array
     - ``PLACE_EMPTY``
     - node stage + 1 to 19
   * - A node's first list or bitmap array
     - ``PLACE_EARLY``
     - node stage + 1 to limit(child level)
   * - Copied array, or an array of a group that already has children
     - exact
     - the group's stage
   * - Standalone leaf under a root pointer
     - ``PLACE_EMPTY``
     - 0 to 19
   * - Standalone level-0 node of a split
     - ``PLACE_EARLY``
     - 0 to limit(0)
   * - Chain node at level l
     - ``PLACE_EARLY``
     - stage of the node above + 1 to limit(l)
   * - Leaf array of the split node
     - ``PLACE_EMPTY``
     - split node stage + 1 to 19
   * - Result arrays
     - result memory
     - none

The limit of level l is 16 + l for IPv4 and l + 4 for IPv6, capped at 19. A leaf array and the list and bitmap arrays of a node use two stages, kept while the group has children. Deletes set ``reserve_ok`` in their requests, except for the blocks of a collapse or a shrink.

Moving a copied array
~~~~~~~~~~~~~~~~~~~~~

The arrays of a node form two groups that each share one stage: the leaf group (the leaf array of a list node, or the four quarter leaf arrays of a bitmap node) and the internal group (the list and bitmap arrays, or their quarter arrays). A copy of an array of an existing group first asks for the group's stage exactly. When an insert finds that bank full, the whole group moves to another bank:

- a leaf group may move to any bank from the node's stage + 1 to 19, chosen with ``PLACE_EMPTY``;
- an internal group may move to any bank from the node's stage + 1 to the lower of limit(child level) and the smallest child stage of the group's nodes minus 1, chosen with ``PLACE_EARLY``. The smallest child stage is the lowest leaf or internal stage among the group's nodes that have children of that kind.

A move starts from one of the refusals below. Each is the refusal of a request asked for exactly in the stage of a group that already holds elements. The refused array itself may be empty (a parent without a bitmap array, a quarter without leaves or lists), and it is then built by a direct write in the new bank.

.. list-table::
   :header-rows: 1
   :widths: 22 30 22 26

   * - Plan
     - Refused request
     - Group that moves
     - Edited arrays of the group
   * - ``PlanLeafAdd``
     - First, the node's leaf array of the quarter
     - Node's leaf group
     - That leaf array
   * - ``PlanSplit``
     - First, the node's list array of the quarter, which gains the top of the chain
     - Node's internal group
     - That list array
   * - ``PlanSplit``
     - Removal copy, the node's leaf array of the quarter, which loses the old leaf
     - Node's leaf group
     - That leaf array
   * - ``PlanConvert`` under a parent
     - First, the parent's bitmap array of the quarter, which gains B
     - Parent's internal group
     - That bitmap array and the parent's list array of the same quarter, which loses the list

When the allocator refuses such a request, ``pys_lpm_upd_move`` takes the row of the group's node and records, per array of the group, its base, its element count and whether it holds elements. For a conversion the group's node is the parent P, so the unit takes P's row, P's stage, the limit of the converted list's level and the quarter of P's key byte, all held since the walk. A slot table of eight entries covers the list and bitmap arrays of four quarters, and a list node uses the first list and bitmap slots only. For an internal group the engine then reads every node of the group from the old bank, one at a time (states ``StMoveRead`` and ``StMoveWait``), and the unit keeps the smallest child stage. A list node has at most 16 such nodes and a bitmap node at most 256. In a conversion the list being converted is one of them, and its children become B's children in the same stages. When the range is empty or holds only the old bank, the engine frees what it took for the command and follows the no-memory rule.

The refused array is then requested again with the range and the move policy, and the plan's other requests follow as usual, so the chain of a split continues after the new stage. Every other array of the group that holds elements is then requested exactly in the new stage at its own size (``StepMove``). The build copies each edited array with its edit from the old bank to the new one, and after the plan's own build steps copies every other array of the group with no edit. The anchor's commit writes the new stage and every new base in its one write, and the old arrays of the group are freed after the commit, deferred. They use the extra free slots that a shrink uses, because a shrink belongs to a delete and a move to an insert. The new bank is chosen for the refused array alone, so the group's other arrays may not fit there. When one of them (a ``StepMove`` request, or the parent's list array of a conversion) is refused in the new bank S, the engine frees everything it took for the command at once and starts the allocation again from the plan's first request, with the group's range now starting at S + 1. It does not wait for ``alloc_idle_i`` or walk again, because the table has not changed and the refusal concerned one bank only. This repeats until the range is empty, so a command tries at most 19 banks, and then follows the no-memory rule. Any other refusal follows the no-memory rule at once. The walk after the retry plans the move afresh from the group's own bank.

At most one group moves per command. A refusal after a group has moved follows the no-memory rule, even when it comes from the other group of the node, as in a split whose internal group has moved and whose removal copy is then refused.

A conversion that moves P's internal group differs from the other moves in three points:

- P's list array loses the list in the new stage. It is requested exactly there, after B's bitmap array and the new array of B's quarter, and copied with the removal from the old bank. The end-slice rule does not hold for it, because a slice would stay in the old bank. When the move starts, the engine turns a planned slice back into a removal copy and the whole old list array is freed after the commit. A list array that held only the converted list is dropped as before.
- When B gains its first leaf array (a new leaf child of a list without leaves), that array is placed after B's new stage, from the new stage + 1 to 19. The move's range therefore ends at stage 18 at most in that case.
- The commit rewrites P with B's child code, the new internal stage, the new bitmap and list bases of the quarter and the new bases of every other moved array.

A split whose removal copy moves the node's leaf group has already taken its chain and the arrays of the split node. The removal copy is requested again with the leaf group's range, and the commit rewrites the node with the top of the chain, the new leaf stage and every new leaf base.

The old bank is not left out of the range. The allocator cannot leave one bank of a range out, and it has just refused the old bank for the edited array. If frees have since given that bank a large enough block, the group is copied into new blocks of the same bank, which is still correct.

The allocation log holds 28 entries. The largest command is a split below a bitmap node that moves the node's internal group, with up to 16 chain nodes, the leaf and result arrays of the split node, the removal copy and seven other arrays of the group, 26 blocks in all. A split that moves the leaf group takes at most 22 blocks and a conversion that moves at most nine.

Only inserts move groups. A delete copies in its group's own bank and uses the reserve there, and the blocks of a collapse or a shrink fall back as described under Memory for a shrink. The restore below therefore always stays in one bank.

A move copies between two banks, so ``copy_req_t`` carries a source stage (``src_stage``) besides the destination stage. The copier reads each source row in the source bank and writes the destination bank, with the same done pulse and the same fence. Its reads and writes go to the update arbiters of the two banks. The update paths keep a master in one memory at a time, so the copier waits for its last answer at every switch between the banks. A 64-element bitmap array takes 160 cycles between two banks and 130 cycles in one bank with the bus free (``make -C dv/unit/copy run``, cost lines).

Publication rules
-----------------

- Fence. The commit write is issued only when no build write is waiting for its answer and no copy is waiting for its done pulse. Build writes and copies may otherwise be in flight together, in any order.
- Single write. The commit is one bus request. A node commit carries the node's column mask, so its columns are written in one cycle.
- Commit cycle. The engine cannot see when the memory performs the anchor write, only when its answer arrives, which is at least one cycle later. That answer is therefore the commit: ``commit_o`` pulses with it, and the spacing, the version and the deferred frees all count from it. Counting late is always safe, because each rule only needs the commit to lie no earlier than the cycle in which the write was performed.
- Spacing. A commit write is taken no sooner than 46 cycles (``LookupLatency``) after the previous commit. The first commit after reset may go at once.
- Version. ``version_o`` increments in the cycle after the commit and the completion carries the new value. Commands that commit nothing report the current value.
- Ordering. The next command is taken after the completion and the frees of the previous one, so its walk reads the committed table.

Freeing
-------

A commit unlinks up to four fixed blocks and, when nodes empty, part of the path. They are pushed with ``deferred`` set after the commit, so the reclamation queue holds them for at least a pipeline latency from the cycle in which the anchor write was performed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Freed after the commit
   * - Prefix added or removed
     - The old result array, when it had entries, or only the removed entry when the array shrank in place
   * - Leaf added or removed
     - The old leaf array of the quarter, when it had entries, or only the removed leaf when the array shrank in place
   * - Conversion under a parent
     - The parent's old list array (which holds the list node), the parent's old bitmap array, and the list's result array or the leaf slice of the new child's quarter
   * - Conversion at level 0
     - The list node and its result array or leaf slice
   * - Split
     - The node's old list array and old leaf array (which holds the old leaf), or the old standalone leaf
   * - Node empties
     - The anchor's old array for the removed child, every emptied node below the first one, and the last entry's result array or leaf
   * - Collapse under A
     - A's old list or bitmap array, which holds the top of the chain (or only that element when the array shrank in place), A's old leaf array of the quarter when it had leaves, every chain node below the top, and N's result array and leaf array when they had entries
   * - Collapse under a root pointer
     - Every chain node including the top, and N's result array and leaf array when they had entries
   * - Bitmap node shrunk under a parent
     - The parent's old list array (when it had lists) and old bitmap array, which holds the bitmap node (or only that node when the array shrank in place), each quarter array of the bitmap node that held children, and its old result array only when the delete replaced it (or only the removed entry when the array shrank in place)
   * - Bitmap node shrunk at level 0
     - The bitmap node, each of its quarter arrays that held children, and its old result array only when the delete replaced it (or only the removed entry when the array shrank in place)
   * - Group moved by an insert
     - Besides the frees of the insert itself, every other old array of the group that held elements, at its old stage. The plan's own frees cover the edited arrays, and a conversion frees P's whole old list array.
   * - Next-hop change, /0 route
     - Nothing

A free may be a whole allocation or a slice of one. Slices come from the quarters of a converted node and from arrays that shrank in place.

No memory
---------

Allocation happens before the first build write, so nothing has been written when an allocation fails. The engine then frees every block it took for the command, with ``deferred`` clear, waits for ``alloc_idle_i`` and walks the command once more from the root entry. If an allocation fails again, it frees what it took and completes with no-memory at the current version. The table is unchanged in both cases.

Restoring the reserve
---------------------

A delete that removes an element from the middle of an array in a full memory gets its new array from the reserve, and the old, larger array is then freed elsewhere. Without a repair, the next large delete would find no block of the reserve's size. The allocator therefore sets ``from_reserve`` in its answer for every block that it could grant only because ``reserve_ok`` was set (allocator section, Reserve). A delete takes at most one such block, because its array removal is its only request with ``reserve_ok`` set. The blocks of a collapse or a shrink are asked for without it.

When the removal copy of a delete came from the reserve, the engine puts the array back after the commit (``pys_lpm_upd_restore``). The engine stays in ``StFinish`` and holds the completion until the restore ends:

#. The old array that the copy replaced is kept, not freed. The other frees of the command go out as usual.
#. The engine waits until 46 cycles (``LookupLatency``) have passed since the answer of the commit write, so no lookup still reads the old array.
#. It copies the new array from the reserve block to the base of the old array, with no edit, and waits for the copy's done pulse. The old array is the one the plan removed the element from (its base and element count), which can be a slice of a larger block, for example one quarter's leaves inside a bitmap node's leaf array.
#. It rewrites the anchor with the base of the old array. This is the commit write of the command with the one base changed, built from the same plan. The table's routes do not change, so the write publishes no new version, does not pulse ``commit_o`` and does not restart the commit spacing.
#. Once the answer of that write has arrived, it frees the reserve block and the last element of the old array, deferred. For a result array that element is freed only when it holds a pair of its own, which is when the old array held an odd number of entries.
#. It waits for ``alloc_idle_i``, so that the freed reserve block has left the reclamation queue and merged, and then pushes the completion. The next command is taken only after this, so the reserve is whole again before any later command allocates.

The restore write comes at least 46 cycles after the commit, because the copy starts only then. The reserve block is queued only after the answer of the restore write, so the write has been performed and the hold of the reclamation queue counts from a cycle in which lookups already see the old array again. The next commit comes at least 47 cycles after that answer, because the reserve block is held that long in the reclamation queue before ``alloc_idle_i`` can rise. A lookup therefore overlaps at most one of the two writes, and both show it the same routes.

The restore needs no allocation, so it cannot fail. It costs one copy, one write and at least 46 cycles on the deletes that used the reserve. While the restore runs, its copy and its write use the engine's copier and bus ports, and their answers are kept from the write fence of ``pys_lpm_upd_access``.

The engine unit test ``reserve_restore`` marks every grant to a delete with ``reserve_ok`` as taken from the reserve. Its bench checks that the copy back starts at least 46 cycles after the commit, that the anchor write follows the copy's done pulse and goes to the anchor's row, that the reserve block is freed only after that write is answered, and that the completion comes after the reserve block is back on the free lists. The top-level test ``review_reserve_restore`` runs the case with the real allocator, in a bank whose only free block of order 9 or more is the reserve.

Internal errors
---------------

The engine raises ``error_o`` for one cycle, in the cycle after the event, when the walk reads something that no committed table contains, or when the allocator or the copier answers a request that the engine never made. ``pys_lpm_top`` passes it to ERR_STATUS.ENGINE.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition
     - Handling
   * - The walk is about to follow a node or leaf pointer to a stage above 19
     - The command is abandoned before the read
   * - A node read by the walk holds no prefix and no child
     - The command is abandoned instead of the decode
   * - A stored leaf is longer than its family allows (32 or 128)
     - The command is abandoned instead of the decode
   * - An allocation answer while no allocation request is outstanding
     - The answer is ignored
   * - A copy done pulse while no copy is outstanding
     - The pulse is ignored, so the fence count cannot wrap

An abandoned command completes at the current version with status internal error (code 6) and with nothing written. The walk comes before any allocation or build, and a retry walk starts only after the blocks of the refused attempt were returned, so no block is held at that point. The register block counts no such completion and records it only through ``error_o`` (ERR_STATUS.ENGINE, kind 3 with tag zero), so the command tag appears only in the completion.

The walk cannot pass the last level of its family, because it descends from a node only while the prefix is longer than that node's levels, so this needs no check. Other node fields, such as child codes and array bases and stages, are not checked. Most of their values are legal encodings, and a corrupt value there leads to wrong writes that only an audit of the table finds.

The engine unit testbench checks ``error_o`` in every cycle. An assertion (``error_unprovoked_a``) fails when ``error_o`` rises in a simulation that was not started with ``+internal_error_allowed``, which only the engine's internal error test passes.

Cost
----

Each node on the path costs a bus read, a cycle for its facts and a decode cycle, plus the bus wait when the lookups use that memory. Allocations take one request each, and the build issues one write or copy per cycle. A typical IPv4 insert walks four levels, takes one array and copies it, so it needs well under the 46 cycles of the commit spacing, and back-to-back commands are then bound by the spacing rather than by the engine. The 400-cycle budget per update leaves room for the bus to be granted in only a quarter of the cycles of the root table and the result memory. A move adds a bus read and a few cycles for every node of an internal group, so a move of the internal group of a full bitmap node takes well over 400 cycles. A move that tries a later bank repeats the command's allocations once more for each bank tried, without reading the group again. Moves happen only when a bank is full.

Not built
---------

These parts of the plan are not in the engine yet:

- A bitmap node is never collapsed into a leaf. A delete that leaves a bitmap node with one prefix or one leaf child performs the plain delete. Such a node exists only after a shrink was left out for lack of memory, so the bound under Churned tables is not affected.
- Only one group moves per command. A split that needs both of its node's groups moved completes with no-memory.
- A conversion moves P's internal group only when the bitmap array is refused. When the bitmap array is granted in the old bank and the list array's removal copy is then refused there, or when B's leaf array of the quarter is refused in its bank, the insert completes with no-memory.
- The engine does not keep ready blocks of its own. Every block is requested from the allocator during the command.
- Completion and freeing do not overlap the walk of the next command.
