Update engine
=============

The update engine applies one route command at a time. It walks the table through the update access bus, decides what has to change, takes the blocks it needs from the allocator, builds every new node and array in those blocks, waits until all of them are written, and publishes the change with one write to the anchor. The blocks that the commit unlinks go to the reclamation queue and the completion carries the new table version. A lookup therefore sees the table before the command or after it, never a mix.

The engine is ``pys_lpm_upd_engine`` and is built from the units below. The control unit holds the command state machine with the command, plan and walk records. The path unit holds the registers filled along the walk and contains the walk unit, with its node decoders, and the plan unit, with the kind unit. The blocks unit holds the allocator handshake and the record of the blocks a command has taken. The apply unit contains the step order, the shrink unit, the move unit and the build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Job
   * - ``pys_lpm_upd_control``
     - The command state machine, the command, plan and walk records, the bottom node of a split, and the retries after a refusal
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
     - The window, tried banks, requests, copies, new bases and frees of a group that moves because its bank refused or did not admit a copy
   * - ``pys_lpm_upd_split``
     - Comparison of a stored leaf with the new prefix and layout of the node where they part
   * - ``pys_lpm_upd_list_conv``
     - A full list node turned into a bitmap node over the same child arrays
   * - ``pys_lpm_upd_node_edit``
     - A list or bitmap node with one entry changed and new array bases
   * - ``pys_lpm_upd_build``
     - The data of every build write, copy request and commit write
   * - ``pys_lpm_upd_apply``
     - The units that turn a captured plan into allocation requests, build writes and copies, and the commit write, with the internal and the leaf move context
   * - ``pys_lpm_upd_steps``
     - The order of the allocation and build steps of a plan, and the request of each allocation
   * - ``pys_lpm_upd_blocks``
     - The allocator handshake, the step and chain index, the second request of a step, the block given back at once, the log of blocks taken and the pointers kept for the build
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
   * - Delete leaves a bitmap node with 2 to 12 entries
     - The bitmap node becomes a list
   * - Delete leaves a bitmap node with one list or bitmap child and no prefix
     - The bitmap node becomes a list. Once skip nodes are built, it merges into a skip node instead (Merge on delete).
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

The bound below counts 2-unit lists, which are specified and not built yet. Until they are, E and F are zero.

Take a table reached through any sequence of commands in which no shrink, collapse, merge or narrowing was left out for lack of memory and no command got no-memory, and the same routes loaded fresh by inserts alone. The two tables have the same nodes, skip nodes, leaves and result entries (counted in pairs). The differences allowed come from the two hysteresis gaps:

- A node holding 13 to 16 entries can be a bitmap node in the churned table and a list in the fresh one. H counts these nodes.
- A list array (or a skip target) whose elements are all small lists, one at least with exactly four entries, can be 4-unit in the churned table where the fresh one is 2-unit. E counts the lists stored at 4 units in the churned table and at 2 units in the fresh one.
- A bitmap node of the first kind keeps an array per quarter, and the fresh list keeps one array for all of its lists. A quarter whose lists are all small can be 2-unit while the fresh array is 4-unit, because a list in another quarter is not small. F counts the lists stored at 2 units in the churned table and at 4 units in the fresh one, which happens only there.

Then:

- leaves, skip nodes and result pairs are equal;
- bitmap nodes are H more and list nodes H fewer;
- node memory is exactly 12 H + 2 E - 2 F units (96 H + 16 E - 16 F bytes) more.

A fresh load is not affected by either gap, because it only grows nodes. A conversion sizes each quarter on the fresh rule and a conversion that takes a list out of an array narrows it on the same rule (Skip nodes and 2-unit lists, Inserts).

Skip nodes and 2-unit lists
---------------------------

Skip nodes and 2-unit lists are specified in this section and not built yet. The engine builds neither, and the other sections of this document describe it as it is.

Canonical form
~~~~~~~~~~~~~~

After every commit a table has the canonical form of the trie geometry in the specification, for both families:

- a subtree with one route is a leaf;
- a list or bitmap node never holds no prefix and a single list or bitmap child, because every such run of levels is one skip node, and a skip node never targets another skip node;
- a list array is 2-unit exactly when every element in it is a small list (at most four entries and no list or bitmap child), except for the arrays that the hysteresis below keeps at 4 units;
- node kinds follow the thresholds above.

The exceptions are the ones left when memory is short: a shrink, a collapse, a bitmap merge or a narrowing of a delete, and a narrowing of a quarter at a conversion, each left out for lack of memory, which leaves the node or array as it was.

Walk through a skip node
~~~~~~~~~~~~~~~~~~~~~~~~

At a skip node S at level L with count k, the walk compares the command's prefix with the stored key bytes. The divergence level d is the first level l from L to L+k-1 at which the prefix ends (its length is at most 8l+8) or its key byte differs from the stored one. When there is none, the walk continues at the target with level L+k, as a lookup does. Otherwise an insert splits S, and a delete completes as not-found, because a skip node holds no prefix.

The path buffer keeps S at level L, marks levels L to L+k-1 as single-entry and holds no pointer for levels L+1 to L+k-1. The searches of the emptied case and of a collapse therefore pass over a skip node as over a run of single-entry nodes, and free it once. The walk also records whether each node on the path sits in a 2-unit slot.

Inserts
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 48 14 14

   * - Case
     - Change
     - Anchor
     - Status
   * - Leaf with another prefix, chain of two or more levels
     - The chain becomes a skip node from the level below the node to the level above the split level, whose target is the bottom node of the split. The bottom node holds two entries and no list child, so it is a 2-unit list with ``target_small`` set. The skip node enters the node's list array, widening it when it is 2-unit, or stands alone under a root pointer. The target is placed after it (Placement).
     - Node, or root entry under a root pointer
     - inserted
   * - Leaf with another prefix, chain of one level
     - The bottom node enters the node's list array at that array's size, or stands alone at 4 units under a root pointer. A new list array takes the size of its first element.
     - Node, or root entry
     - inserted
   * - Prefix that ends or diverges inside a skip node
     - Split of the skip node (below)
     - The skip node
     - inserted
   * - Fifth entry of a list in a 2-unit array, or a first list or bitmap child of such a list (a split of one of its leaves)
     - The array is copied at 4 units with the list replaced by its new form (``EDIT_REPLACE``). A list that is a 2-unit skip target is rebuilt as a 4-unit target instead (Targets in new blocks).
     - The array's node, or the skip node
     - inserted
   * - A full list that is a skip target
     - The conversion builds the bitmap node as a target in a new block (Targets in new blocks)
     - The skip node
     - inserted

A split of a leaf of a 2-unit list X takes the leaf split row and the widening row together. X gets a list child (the skip node or the bottom node), so X's own array is widened and X is written into it in 4-unit form with its new list base and leaf base.

A conversion sizes each quarter of the bitmap node B on the rule of a fresh load. When the list array of the converted list X is 2-unit, every quarter gets the 2-unit flag. When it is 4-unit, the engine reads it (``StSiblingRead``, at most 4 rows, because X has at most 16 entries) and finds the quarters whose lists are all small. Each such quarter gets a narrowing copy of its slice of X's array in a new block, and its flag and base point to the copy. The other quarters keep their 4-unit slices. The copies, at most four, are asked for exactly in X's internal stage, which becomes B's. A copy that the bank cannot fit is left out for lack of memory, and its quarter keeps its 4-unit slice, so a narrowing never moves a group and never causes no-memory. The narrowed slices of X's old array are freed after the commit, deferred.

A conversion that takes a list out of a 4-unit array of its parent narrows that array when every element left in it is a small list, with the same read. A table loaded by inserts alone therefore has every array at its canonical size.

Split of a skip node
~~~~~~~~~~~~~~~~~~~~

Let S be the skip node at level L in stage s with count k and target T in stage t, and let d = L+j be the divergence level of the new prefix P, with j from 0 to k-1. The split builds:

- when j >= 1, a skip node S1 at level L with count j, the first j bytes of S and target N;
- a 4-unit list node N at level L+j with two entries. One is P, an internal prefix when its length is at most 8(L+j)+8 and otherwise a leaf child at its key byte. The other is a child at the stored byte of level L+j;
- when j <= k-2, a skip node S2 at level L+j+1 with count k-j-1, the last k-j-1 bytes of S, target T and the ``target_small`` of S, which is N's list array of one element;
- when j = k-1, no S2. T itself is then N's only list or bitmap child, with N's internal stage t, N's base at T's address and ``list_small`` equal to the ``target_small`` of S. T is neither copied nor moved;
- N's leaf array of one leaf, or its result array of one entry.

The commit overwrites S in place with S1, or with N when j = 0, in one 4-unit write. S is therefore the anchor, and neither its parent nor T changes. N goes in a stage from s+j to t-(k-j) (stage s when j = 0, in place of S), S2 in a stage from N's stage + 1 to t-(k-j-1), both from the bottom of their ranges (Placement), and N's leaf array anywhere after N's stage. A split takes at most three blocks (N, S2 and the leaf or result array), all new, copies nothing and frees nothing. A refused block follows the no-memory rule, because none of them is a copy in the stage of an existing group.

Targets in new blocks
~~~~~~~~~~~~~~~~~~~~~

A skip target T in stage t is rebuilt in a new block T' when it changes size or kind: a 2-unit list that widens, a 4-unit list that narrows, a full list that converts and a bitmap node that shrinks. The same rule places T' in every case. It is asked for before any new array of its own, in at most two requests:

#. T's own stage, exactly. A range of one bank takes the bank whenever it fits the block.
#. When that bank cannot fit it, the policy of a new target of its level over s+k to the lowest of limit(L+k) and each child stage of T minus 1. That is ``PLACE_EARLY`` above the last level of the family and ``PLACE_LATE`` at the last level.

Every stage of that range keeps s+k <= t' and puts T' before its arrays, and t lies in it, so the second request is refused only when no legal bank can hold T'. A new first array of T' (the list array of a list that gets its first list child, for example) is then placed after T' like any first array. The skip node is the anchor and gets the new target, with ``target_small`` for its size, in its one write. T's old block is freed after the commit, deferred.

In an insert, a refusal of the second request follows the no-memory rule. A target at the last level reserves nothing, so its own bank can be full when it widens from 2 to 4 units or converts into a 16-unit bitmap node. The second request then moves it to the latest bank from limit(L+k) down to s+k that admits it, or failing that to the bank of that range with the largest spare that can hold it, and the insert answers no-memory only when no bank of the range can hold the block. Nothing below the target has to move with it, because a last-level node has no children. The range can be full while other banks are empty, and the move of the group that holds the skip node that would open it (specification, Rules) is not built.

In a delete (a narrowing or a shrink of T), both requests are made without the reserve and a refusal falls back to the plain delete, as for a shrink, so a delete never answers no-memory for a target.

Merge on delete
~~~~~~~~~~~~~~~

A delete can leave a node N at level l with no prefix and a single list or bitmap child C, when it removes a prefix of N, a leaf child of N, or the child of an emptied path whose anchor is N. N then merges with the skip nodes next to it into one skip node M:

- S_up, the skip node whose target is N, when there is one (from the path buffer);
- S_down, when C is a skip node. The engine reads it (``StMergeRead``) for its bytes and target.

M starts at the level of S_up, or of N without S_up. Its count is the sum of the counts of S_up and S_down plus one, its bytes are those of S_up, the index of C at level l and those of S_down, and its target is the target of S_down with its ``target_small``, or else C in N's internal stage, with ``target_small`` set when C is a list in a 2-unit array of N.

- With S_up, M overwrites S_up in place. The anchor is S_up.
- Without S_up and with N a list node, M overwrites N in place. N had a list or bitmap child, so it is not small and sits in a 4-unit slot (under a root pointer or in a 4-unit array), where M fits. The anchor is N.
- Without S_up and with N a bitmap node, M is a new 4-unit element. It enters the parent's list array (widened when 2-unit) while N leaves the parent's bitmap array, with the parent as anchor, or it becomes a standalone level-0 block with the root entry as anchor. This replaces the shrink of a bitmap node left with one list or bitmap child and follows the rules of a shrink, including the fallback to the plain delete when memory is short.

Only the last case takes memory, so a merge never makes a delete fail. The blocks of N (when it is not overwritten), its result array or leaf array, S_down, and the rest of any array that held C are freed after the commit, deferred. C's own element stays where it is as M's target, so a slice of its old array is freed around it. M keeps the stage rule of its target, because each node and skip node of the run already took at least one stage per level.

A delete that empties the whole subtree of a skip node's target removes the skip node with the emptied path. A collapse into a leaf replaces the skip nodes of its chain of single-entry nodes together with the nodes, and frees them. Neither needs a rule of its own.

Collapse of a bitmap node
~~~~~~~~~~~~~~~~~~~~~~~~~

A bitmap node left with one prefix or one leaf child collapses into a leaf as a list does. The remaining route is found by the scan of ``pys_lpm_upd_shrink``, which gives its position or its leaf index, and the leaf, the anchor and the frees follow the list case. Its blocks are asked for without the reserve, with the fallback of a collapse.

Element size changes
~~~~~~~~~~~~~~~~~~~~

A list array widens in an insert when one of its lists needs a fifth entry or a list or bitmap child, or a skip node enters it. The array is copied at 4 units with the insert's edit (``resize`` set, and ``EDIT_INSERT`` or ``EDIT_REPLACE``), and its node, the anchor, gets the flag and the new base. The copy is asked for in the group's stage like any copy, so a refusal moves the group.

A list array narrows in a delete when, after the delete, it holds no skip node and every list in it has at most three entries and no list or bitmap child. Because a full scan on every delete would cost too much, the engine checks this only when the delete

- edits a list of a 4-unit array and leaves it with at most three entries and no list or bitmap child, or
- removes an element from a 4-unit array.

It then reads the rows of the array (``StSiblingRead``), at most 4 under a list node and 16 under a quarter of a bitmap node, and checks every element. When the array qualifies, its copy is a narrowing copy with the delete's edit, and its node is the anchor. A 4-unit skip target narrows on the same condition into a new 2-unit block, placed as under Targets in new blocks, with the skip node as anchor. A delete that narrows asks for all of its blocks without ``reserve_ok``, and a refusal falls back to the plain delete as for a shrink, so the reserve restore never meets a resized array.

An array that widened at a fifth entry narrows only when its largest list has come down to three, so a route inserted and deleted again at the boundary rebuilds the array once and not on every pass. A skip node is always a 4-unit element, and an array that holds one never narrows.

A shrink of a bitmap node builds the list's array of list children 4-unit when any quarter's list array is 4-unit, and copies the 2-unit quarter arrays into it with widening, in the same one copy per quarter. Otherwise that array is 2-unit. The blocks and their count are those of a shrink today, asked for without the reserve.

Existing operations
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Operation
     - Skip targets and size flags
   * - Group move
     - Skip nodes of a moving internal group are copied as 4-unit elements and keep their targets, which do not move. The move unit counts a skip node as a child in stage t-k+1 when it computes the range. Every array keeps its element size, and the commit writes the same flags with the new bases.
   * - List to bitmap conversion
     - Each quarter of the bitmap node takes the size of its own lists, and its list base points into the list's array or to the narrowing copy of its slice (Inserts). A skip target converts into a new block as under Targets in new blocks.
   * - Bitmap to list shrink
     - The list takes the size of the place it goes to: the parent's list array (widened when the list is not small and the array is 2-unit), a new block of its own size placed as under Targets in new blocks when it is a skip target, with the skip node as anchor, or 4 units under a root pointer. Its own list array follows the shrink rule above.
   * - Collapse into a leaf
     - Skip nodes of the chain are freed with it. A bitmap node collapses like a list.
   * - Reserve restore
     - Only plain deletes take a reserve block, and their anchor is a list or bitmap node, never a skip node. The restore copies the array back at its own element size and rewrites the anchor with the old base in the new layout, keeping the flags as committed.
   * - Root replacement
     - A root pointer may point to a level-0 skip node. Its splits and merges overwrite it in place and leave the root entry alone. The root entry is the anchor where it is today, and for a level-0 bitmap node that merges into a new standalone skip node. Lists under a root pointer are always 4-unit and never narrow.

Allocation and cost
~~~~~~~~~~~~~~~~~~~

A split of a leaf now builds a skip node and the bottom node, or the bottom node alone, where it built a chain of up to 16 list nodes. The largest insert with the new formats is a split of a leaf of a 2-unit list X that sits in a 2-unit quarter array of a bitmap node W. It takes six blocks: W's widened quarter array, X's new list array holding the skip node, X's leaf array without the old leaf, the bottom node and the bottom node's leaf and result arrays. When W's internal group moves, seven other arrays of the group are added, 13 blocks in all, so the allocation log of 28 entries keeps its size. A conversion takes up to four more blocks for its narrowing copies, 16 in all with both groups moved. A split of a skip node takes at most three blocks, a rebuilt target one, a merge of a list node none, and a narrowing one.

The largest split of a skip node (k = 15 at level 0, the new prefix a leaf at a middle level) costs a root read, a read of the skip node, three allocations, three direct writes, the fence and the commit, with no copy. We estimate about 60 cycles with lookups in 74.4 percent of cycles, against the 113 cycles of the slowest command in the engine's cost run today. The widening of a quarter array of 64 lists copies 256 units, about 35 cycles in one bank. A narrowing check adds at most 16 row reads to the deletes that trigger it, and the check of a conversion from a 4-unit array at most 4. These figures are estimates, to be replaced by the cost run and ``measure_updates`` once the design is built.

Internal errors
~~~~~~~~~~~~~~~

The walk also abandons a command, with ``error_o``, when it reads a skip node with a count of zero, a skip node whose level plus count passes the last level of its family, or a skip target whose code is not list or bitmap.

Shape check
~~~~~~~~~~~

The reference model's shape check compares the table in memory with the canonical form after every commit of the random tests, and after every command in ``node_transitions``. It reads every node through the backdoor and matches it by family, VRF and path with the model's node, comparing:

- the kind (leaf, list, bitmap node or skip node), the level, the prefix count and the child count;
- for a skip node its count, its stored bytes, which must be zero outside the skipped levels, and the path of its target;
- that no list or bitmap node has no prefix and a single list or bitmap child, that no skip node targets a skip node, and that list entries are packed;
- the element size of every list array and skip target against the size rule, allowing 4 units for an array kept in the hysteresis band (every element a small list and at least one with exactly four entries), which the model follows through the commands as it follows bitmap nodes in the gap;
- the stage rule of every skip node (s+k <= t <= limit(L+k)), that no skip node sits in a 2-unit array, and that no list under a root pointer is 2-unit.

The random tests that run the shape check keep memory below the point where a request is refused, so none of the exceptions of the canonical form occurs in them.

The model counts the new changes besides the existing ones: a skip node created, split, merged and removed, an array widened, narrowed and kept in the band.

Tests
~~~~~

The top-level tests for these formats check every lookup against the reference model under traffic:

- a 15-level skip node split at every byte position, and at the first and the last bit of a byte;
- lookups that match every skipped bit but the last;
- /128 pairs that form skip nodes and then lose one host, so the run collapses into a leaf;
- IPv4 skip nodes;
- a skip node placed in a 2-unit array (the case of the review's 2-unit array row), and a shrink over quarters of mixed element size;
- random IPv6 traffic with clustered prefixes, so skip nodes form, split and merge under lookups;
- list arrays widened and narrowed, and ``node_transitions`` and the churned-table tests extended to skip nodes and 2-unit lists. The churned-table tests check the bound under Churned tables exactly, with H, E and F counted by the shape model;
- the cases of the design review of these formats: a conversion from a 4-unit list array whose quarter 0 holds only small lists, a churned bitmap node with a 2-unit quarter beside a widened one, a 2-unit skip target that widens with its leaf array in the next stages and its own bank full, and an IPv6 skip at level 0 (k = 15) split at level 7 after its target was placed;
- ``review_ipv6_pairs`` with the pass rule of the specification (Memory arithmetic), which measures the level-8 skip nodes against banks 8 to 12.

Placement
---------

The rule and the figures behind it are in the specification (Placement of nodes in stages). The engine chooses the request of every block as below, and the allocator chooses the bank.

.. list-table::
   :header-rows: 1
   :widths: 30 14 30 14 12

   * - Block
     - Policy
     - Stages (``stage_lo``, ``stage_pref``, ``stage_hi``)
     - ``resv``
     - ``covered``
   * - IPv4 node's first list or bitmap array, and an IPv4 chain node at level l into the node above
     - ``PLACE_EARLY``
     - node stage + 1, node stage + 4, limit(child level)
     - 0
     - no
   * - IPv6 node's first list or bitmap array, and an IPv6 chain node into the node above
     - ``PLACE_EARLY``
     - node stage + 1, node stage + 2 if the node's parent is a bitmap node, else node stage + 1, the lower of node stage + 2 and limit(child level)
     - size, or 0 for an array of level-15 nodes
     - no
   * - The same when no bank of that range admits it
     - ``PLACE_ROOM``
     - node stage + 1, none, limit(child level), or the lower of that and node stage + 4 when the node's parent is a bitmap node
     - size, or 0 for an array of level-15 nodes
     - no
   * - Target of a new IPv4 skip node above the last level (with skip nodes)
     - ``PLACE_EARLY``
     - s+k, the lower of s+4k and limit(L+k), limit(L+k)
     - 0
     - no
   * - Target of a new IPv6 skip node above the last level (with skip nodes)
     - ``PLACE_EARLY``
     - s+k, s+k+1 if the skip node's parent is a bitmap node else s+k, limit(L+k)
     - size
     - no
   * - Target of a new skip node at the last level (with skip nodes)
     - ``PLACE_LATE``
     - s+k, none, limit(L+k)
     - 0
     - no
   * - Skip target rebuilt in a new block (with skip nodes), first request
     - exact
     - the target's own stage
     - as for a new target of its level
     - no
   * - The same when its own stage cannot fit it
     - as for a new target of its level
     - s+k, s+k, the lowest of limit(L+k) and each child stage of the target minus 1
     - as for a new target of its level
     - no
   * - Node N re-created at level L+j by a split of a skip node (with skip nodes)
     - ``PLACE_EARLY``
     - s+j, s+j, t-(k-j)
     - size for IPv6, else 0
     - no
   * - Lower skip node S2 of that split (with skip nodes)
     - ``PLACE_ROOM``
     - N's stage + 1, none, t-(k-j-1)
     - size for IPv6, else 0
     - no
   * - Narrowing copy of a quarter slice in a conversion (with 2-unit lists)
     - exact
     - the converted list's internal stage
     - size for IPv6, else 0
     - no
   * - A node's first leaf array, and the leaf array of the split node
     - ``PLACE_EMPTY``
     - node stage + 1, the lower of node stage + g and 19, 19
     - 0
     - no
   * - Copy of an array of a group that holds elements, or a new array of such a group
     - exact
     - the group's stage
     - size for an IPv6 list or bitmap array above the last level, else 0
     - IPv6 list or bitmap array above the last level, or a delete
   * - Standalone leaf under a root pointer
     - ``PLACE_EMPTY``
     - 0, 0, 19
     - 0
     - no
   * - Standalone level-0 node of a split, list of a level-0 shrink
     - ``PLACE_EARLY``
     - 0, 0, the lower of limit(0) and each child stage of the node minus 1
     - 16
     - no
   * - Bitmap node of a level-0 conversion, first request
     - exact
     - the list's own stage
     - 0
     - yes
   * - Bitmap node of a level-0 conversion, when the list's stage refuses it
     - ``PLACE_EARLY``
     - 0, 0, the lower of limit(0) and each child stage of the node minus 1
     - 0
     - no
   * - Refused array of a group that moves
     - ``PLACE_ROOM``
     - the group's window, without the banks marked as tried
     - as for its copy
     - no
   * - Result arrays
     - result memory
     - none
     - 0
     - no

The gap g is 4 for IPv4 and 2 for IPv6, and 5 for an IPv6 node whose parent is a bitmap node. Such a node's internal window stops at node stage + 4 and its leaf window starts at node stage + 5 (specification, Groups and windows). In other rows ``stage_pref`` is capped at ``stage_hi`` + 1, which leaves the preferred range empty. The engine does not apply the gap of 5, its two windows or the cap of a leaf array's ``stage_pref`` at 19 yet. It still asks for the leaf array with ``stage_pref`` at node stage + g, capped at 20. The limit of level l is 16 + l for IPv4 and l + 4 for IPv6, capped at 19. A leaf array and the list and bitmap arrays of a node use two stages, kept while the group has children. Deletes set ``reserve_ok`` in their requests, except for the blocks of a collapse or a shrink.

An IPv6 first list or bitmap array is asked for in two requests at most. The first covers node stage + 1 and node stage + 2 with ``PLACE_EARLY``, and when its answer comes from a bank that does not admit it (``admitted`` clear in the answer), the engine gives the block back at once and asks again over the whole range with ``PLACE_ROOM``.

In the rows for skip nodes, s, k and L are the stage, count and level of the skip node that holds the target or that is split, and t is the stage of its target, all of which the walk holds. With skip nodes the chain of a split of a leaf is a skip node and its target. The skip node takes the request of the top of today's chain (the node's list array, or a standalone level-0 node), and the target is asked for after it. No request then uses the chain-node part of the rows above, because the bottom node of a chain of one level enters the node's list array as the top of a chain does. Wherever a range is bounded by child stages, a skip node counts as a child in stage t-k+1, so a standalone level-0 skip node made by a merge goes in 0 to the lower of limit(0) and t-k.

Reservations
~~~~~~~~~~~~

The allocator keeps the reserved units of each bank from the requests it grants and the frees it takes. Every block request carries ``resv`` as in the table, and every free carries the ``resv`` of the range it returns: its size for an IPv6 list or bitmap array above the last level or a slice of one, 16 for a level-0 list node, and 0 otherwise, which is always the figure of its grant. A slice of a converted node's arrays carries the share of the slice. With skip nodes, an IPv6 skip target above the last level counts as a list or bitmap array of one element, a target at the last level counts nothing, and a standalone level-0 skip node as a level-0 list node, because a split at its first level overwrites it with a list in place. The engine needs no message of its own for reservations, because a reservation changes only when a block is taken or freed.

Moving a copied array
~~~~~~~~~~~~~~~~~~~~~

A copy of an array of a group that holds elements first asks for the group's stage exactly. When an insert finds that bank full, or finds that it does not admit a copy that is not covered, the whole group moves to a bank of its window (specification, Groups and windows), chosen with ``PLACE_ROOM``, the admitting bank with the most spare, or failing that the bank with the most spare that can hold the refused array. The smallest child stage is the lowest leaf or internal stage among the group's nodes that have children of that kind, and later a skip node counts with its target stage t as t-k+1. A move starts from one of the refusals below. The refused array may be empty (a parent without a bitmap array, a quarter without leaves or lists), and it is then built by a direct write in the new bank.

.. list-table::
   :header-rows: 1
   :widths: 20 36 18 26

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
   * - ``PlanConvert`` under P
     - First, P's bitmap array of the quarter, which gains B
     - P's internal group
     - That bitmap array and P's list array of the quarter, which loses the list
   * - ``PlanConvert`` under P
     - Removal copy, P's list array of the quarter, after the bitmap array was granted in P's internal stage
     - P's internal group
     - The same two arrays
   * - ``PlanConvert``
     - B's leaf array of the quarter, which gains the new leaf, in the list's leaf stage
     - B's leaf group
     - That leaf array

A command moves at most one internal group and one leaf group, so ``pys_lpm_upd_apply`` holds two contexts, one instance of ``pys_lpm_upd_move`` of each kind. A split can use both for its node. A conversion can use the internal context for P and the leaf context for B. Each context takes the row of its group's owner (the node, P, or the converted list for B, all held since the walk), and records per array its base, its element count and whether it holds elements. The internal context has eight slots (list and bitmap arrays of four quarters) and the leaf context four. For an internal group the engine then reads every node of the group from the old bank, one at a time (states ``StMoveRead`` and ``StMoveWait``), and the context keeps the smallest child stage. A list node has at most 16 such nodes and a bitmap node at most 256. In a conversion the list being converted is one of them, and its children become B's children in the same stages.

The refused array is then requested again with the window and ``PLACE_ROOM``, and the plan's other requests follow as usual, so the chain of a split continues after the new stage. Every other array of the group that holds elements is then requested exactly in the new stage at its own size (``StepMove``). The build copies each edited array with its edit from the old bank to the new one, and after the plan's own build steps copies every other array of the group with no edit. The anchor's commit writes every new stage and base in its one write, and B's row, a build write, carries B's new leaf stage and bases. The old arrays of both groups are freed after the commit, deferred, in the extra free slots that a shrink uses (at most seven and three, of twelve).

The second refusal of a conversion's internal group, the removal copy of P's list array, comes after the bitmap array has been granted in P's old stage. The engine then gives back every block the command took, starts the internal context, and starts the allocation again from the plan's first request, so the bitmap array is asked for in the window as for the first refusal. The internal context then leads the allocation as after any other restart (Trying every bank), and a leaf context that B's leaf array had started chooses its bank afresh.

The leaf context of a conversion takes B as ``pys_lpm_upd_list_conv`` builds it from the list, so its four quarter arrays are slices of the list's one leaf array. The quarter of the new leaf is the edited array. The other quarters that hold leaves are copied unedited as ``StepMove`` arrays and freed as slices, and with the plan's free of the edited quarter the whole old leaf array goes back. B's row, which the build inserts into P's bitmap array, carries the new leaf stage and every new leaf base, and P's commit carries only the internal group's bases.

The two groups of a conversion bound each other, because B is a node of P's internal group and its leaves lie after it:

- B's leaf window starts one stage after B, which is the internal group's new stage once that group has a bank and otherwise P's internal stage.
- The internal window ends one stage before B's new leaf stage once the leaf group has a bank.

The node scan of the internal group has already counted the list's old leaf stage as a child stage. That bound stays after B's leaves move, so the internal window can be narrower than the rule needs, never wider.

Trying every bank
~~~~~~~~~~~~~~~~~

The new bank is chosen for the refused array alone, so another array of the group may not fit there. When a ``StepMove`` request, or P's list array of a conversion, is refused in the new bank S, the engine marks S as tried in that context, unless the other context holds blocks in S, and gives back at once every block it took for the command, those of the other context included. It then starts the allocation again with the refused context as the lead: the lead context's refused array is asked for first, with ``PLACE_ROOM`` over its window less the banks it has marked, followed by its ``StepMove`` requests, and then the plan's requests in their usual order, in which the other context chooses its bank afresh. The old bank counts as tried from the start. The engine does not wait for ``alloc_idle_i`` or walk again, because the table has not changed and the refusal concerned one bank only. When every bank of a context's window is marked, the command follows the no-memory rule.

Giving back both contexts, and leaving S open when the other context held blocks there, is what lets the other group leave a bank that the lead group needs, as when an internal group of 12 units takes the only 1,024-unit block that the node's leaf group needs for its four arrays. A window holds at most 19 banks, so a command restarts at most 18 times for each context, and once more for each bank left open. With the tried mask in the context, the allocator excludes marked banks by clearing their rank, so the mask goes in the request as ``stage_mask``.

A copy that is not covered and that no bank of its window admits or can hold, other than its own, is made in its own bank when it fits there, so the admission test alone never causes a no-memory.

The engine applies these rules as follows:

- ``pys_lpm_upd_apply`` records which context's refusal restarted the allocation. The restart gives back the log in ``StFailFree`` and passes through ``StMoveRead``, which reads the nodes of an internal group that has just started and checks both windows. The allocation then starts at the lead's refused step (``StepChain`` for the internal context, and for the leaf context ``StepChain``, ``StepRem`` or ``StepConv`` by the plan).
- While the lead has blocks to take, its ``StepMove`` requests follow its refused array. The usual order then resumes, at the plan's first request or, when that request was the lead's, just after it, and the lead's removal copy or B's leaf array is left out of it. The other context's ``StepMove`` requests come last, as usual.
- A bank is marked in the refused context unless the other context holds blocks there, and a bank is left open once per context, so that a context that keeps meeting the other group in one bank still runs out of banks.
- Only a grant of the edited array in its group's own bank is tested for admission. The grant of the refused array over the window and the ``StepMove`` grants in the new bank are kept whether or not their bank admitted them, and only a refusal (``ok`` clear) marks a bank.
- A block that the engine does not keep (an unadmitted IPv6 first array, or the unadmitted copy that starts a move) is freed with ``deferred`` clear and its ``resv`` before the next request goes out, so that its bank counts it again.
- A move started by an unadmitted copy falls back to the group's own bank when the window holds no unmarked bank or when the allocator refuses the window request. The engine gives back every block of the command and asks for the edited array exactly in its own bank with ``covered`` set, and a refusal there follows the no-memory rule.
- Every IPv6 chain node of a split is asked for like a first array, with the retry over the whole range. Its parent is a bitmap node only for the node below the split node.
- The copies of the internal context come before those of the leaf context, and so do its ``StepMove`` requests unless the leaf context leads. The internal context frees its old arrays in extra free slots 0 to 7 and the leaf context in slots 8 to 11.

Any refusal of a request that is not in a moving group (a chain node, the split node's leaf or result array, a result array) follows the no-memory rule at once, because the allocator has looked at every bank of its range. So a command answers no-memory only when, for one of its arrays, no bank of that array's window can take it, and for a moving group no bank of the window can take the whole group.

The engine unit tests run these paths against the bench's own allocator model, which chooses banks by the policies of the specification:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``copy_move``, ``bitmap_move``, ``split_removal_move``, ``split_both_move``
     - First refusals of leaf and internal groups of list and bitmap nodes, and both groups of one split
   * - ``convert_move``
     - A conversion refused at P's bitmap array
   * - ``convert_removal_move``
     - An IPv6 conversion whose bitmap array is granted in P's internal bank and whose P list array is then refused there
   * - ``convert_leaf_move``
     - An IPv4 conversion refused at B's leaf array, with leaves in all four quarters
   * - ``move_lead_restart``
     - Review case F6 in IPv4. The internal group takes part of the one bank that can hold the leaf group, the leaf group's refusal leads the restart, and both groups are placed
   * - ``move_refused``, ``unadmitted_move``
     - No-memory with every bank full, and the copy made in its own bank as a covered request

At the top level, with the real allocator, ``move_conversion_parent_list`` and ``move_conversion_leaf`` run the two conversion refusals in IPv6 and pass. No top-level test runs review case F6.

Blocks of a command
~~~~~~~~~~~~~~~~~~~

The allocation log holds 28 entries, the largest number of blocks a command can take. That command is an IPv6 split below a level-0 bitmap node that moves both groups of the node: 15 chain requests (the first is the node's list array with the top of the chain), the leaf and result arrays of the split node, the removal copy of the node's leaf array, seven other arrays of the internal group and three other arrays of the leaf group. A conversion that moves both groups takes at most 12 blocks. A restart gives all blocks back first, so the log never holds more than one attempt.

Only inserts move groups. A delete copies in its group's own bank and uses the reserve there, and the blocks of a collapse or a shrink fall back as described under Memory for a shrink. The restore below therefore always stays in one bank.

A conversion that moves P's internal group differs from the other moves in three points:

- P's list array loses the list in the new stage. It is requested exactly there, after B's bitmap array and the new array of B's quarter, and copied with the removal from the old bank. The end-slice rule does not hold for it, because a slice would stay in the old bank. When the move starts, the engine turns a planned slice back into a removal copy and the whole old list array is freed after the commit. A list array that held only the converted list is dropped as before.
- When B gains its first leaf array (a new leaf child of a list without leaves), that array is placed from B's new stage + 1, with the gap of the family as preferred start. The move's window therefore ends at stage 18 at most in that case.
- The commit rewrites P with B's child code, the new internal stage, the new bitmap and list bases of the quarter and the new bases of every other moved array.

A split whose removal copy moves the node's leaf group has already taken its chain and the arrays of the split node. The removal copy is requested again with the leaf group's window, and the commit rewrites the node with the top of the chain, the new stages and every new base of both groups.

The first choice may be the old bank. The allocator cannot leave one bank of a range out, and it has just refused the old bank for the edited array. If frees have since given that bank a large enough block, the group is copied into new blocks of the same bank, which is still correct.

A move copies between two banks, so ``copy_req_t`` carries a source stage (``src_stage``) besides the destination stage. The copier reads each source row in the source bank and writes the destination bank, with the same done pulse and the same fence. Its reads and writes go over the bus row to the two banks. The update paths keep a master in one memory at a time, so the copier waits for its last answer at every switch between the banks. A 64-element bitmap array takes 160 cycles between two banks and 130 cycles in one bank with the bus free (``make -C dv/unit/copy run``, cost lines).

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

The no-memory rule applies only to a refusal that leaves no bank for some array of the command: a request over a range that the allocator refused, or a moving group whose window has every bank marked as tried (Trying every bank). A refusal in the exact stage of a group starts a move instead, and a refusal of one array of a moving group in its new bank tries the next bank.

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

Each node on the path costs a bus read, a cycle for its facts and a decode cycle, plus the bus wait when the lookups use that memory. Allocations take one request each, and the build issues one write or copy per cycle. A typical IPv4 insert walks four levels, takes one array and copies it, so it needs well under the 46 cycles of the commit spacing, and back-to-back commands are then bound by the spacing rather than by the engine. The 400-cycle budget per update leaves room for the bus to be granted in only a quarter of the cycles of the root table and the result memory. Moves happen only when a bank refuses a copy, which the placement model (``make placement``) puts at about one insert in 800 for the BGP-like table and one in 230 for the host routes, nearly all of them leaf groups there. Their cost is dominated by the node reads and the copies of an internal group. The worst command moves the internal group of a bitmap node whose 256 children are nearly all bitmap nodes, with lookups in 74.4 percent of cycles all reading both banks. Its leaf group then holds almost nothing, so a second move adds little.

.. list-table:: Worst command with moves, estimate
   :header-rows: 1
   :widths: 50 20 30

   * - Work
     - Cycles
     - Basis
   * - Walk of 16 levels
     - 130
     - about 8 cycles per level with bus waits
   * - 256 node reads of the group, one at a time
     - 1,540
     - request, perform within 4 cycles, answer, next request
   * - 28 allocations
     - 340
     - 12 cycles each from the lists
   * - Copies of 256 bitmap nodes between two banks
     - 2,560
     - 160 cycles per 64 nodes with the bus free, four times that at one idle cycle in four
   * - Fence and commit spacing
     - 50
     -
   * - Total, first bank choice holds
     - about 4,600
     - 11.5 us at 400 MHz
   * - Each restart
     - up to 12,500
     - up to 11 blocks given back as immediate frees of up to 78 list accesses each, at about 14 cycles per access with lookups in 74.4 percent of cycles, and the blocks taken again

A split that moves both groups of an IPv4 level-0 node can restart 16 times for its internal window and 18 times for its leaf window, 34 restarts and about 425,000 cycles, and the no-memory rule then walks and allocates once more. The bound on one command is therefore about 2 x (4,600 + 34 x 12,500), some 860,000 cycles (2.2 ms). The placement model needs no restart in any capacity profile, and one in its directed double move. These are estimates. The top-level test ``move_bitmap_group`` measures the move of such a group without a restart. A level-1 bitmap node with 256 level-2 bitmap children sits in a bank filled through the command port, and the conversion of its last child moves the group with lookups in 74.4 percent of cycles. ``make test`` runs it with 32 children and ``make test-long`` with 256, and the README gives its figure beside the update rate.

Not built
---------

These parts of the plan are not in the engine yet:

- A bitmap node is never collapsed into a leaf. A delete that leaves a bitmap node with one prefix or one leaf child performs the plain delete. Such a node exists only after a shrink was left out for lack of memory, so the bound under Churned tables is not affected.
- Levels re-created by a split of a skip node are not placed, because skip nodes are not built.
- The engine does not keep ready blocks of its own. Every block is requested from the allocator during the command.
- Completion and freeing do not overlap the walk of the next command.
- Skip nodes and 2-unit lists, with everything under Skip nodes and 2-unit lists: the walk through a skip node, splits, merges, the collapse of a bitmap node, widening and narrowing, and the copier's resize and replace edit.
