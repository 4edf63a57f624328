Paysandu-LPM specification
==========================

Paysandu-LPM keeps one multibit trie of stride 8 per table and walks it with a fixed pipeline of 20 stages, each with its own node bank. A lookup reads at most one node per stage and leaves exactly 46 cycles after it arrived. Route changes are built in free memory by the update engine and published by a single write, so a lookup sees either the old table or the new one. The ports and the behaviour seen at them are in ``interface.rst``. This document covers the data structure and the units.

Trie geometry
-------------

Skip nodes are specified in this section and not built yet. Until they are, every child lies exactly one level below its parent, and leaves are the only compressed nodes.

Keys are 128 bits, most significant bit first. An IPv4 address occupies the top 32 bits and the rest are zero. Bit i of a key below means the i-th bit counted from the most significant end, starting at 0.

Each table has a root entry, indexed by {family, VRF}, that holds the /0 route and two root pointers selected by key bit 0. A node at level L is entered with bits 0 to 8L already consumed. It holds the prefixes of lengths 8L+1 to 8L+8 and has up to 256 children indexed by the key byte of its level, bits 8L+1 to 8L+8 (bit 128 reads as zero). IPv4 uses levels 0 to 3 and IPv6 levels 0 to 15. With this offset the common lengths /8, /16, /24, /32, /48, /64 and /128 land in the last row of a node.

Inside a node, a prefix of relative length r (0 to 7) is placed at bitmap position ``pos = 2**r + top r bits of the key byte``, which runs from 1 to 255. For a given key byte the candidate positions are ``prefix_pos(kbyte, r)`` for r = 0 to 7, and the longest match is the largest r whose position is present. Its length is 8L+1+r.

A child lies one level below its parent. The exception is a skip node at level L, which stands for the nodes of levels L to L+k-1 when each of them would hold no prefix and a single list or bitmap child. It carries their k key bytes, and its one child, the target, lies at level L+k. Leaves carry the whole prefix and are compared over its length. Together these give the canonical trie of a route set:

- a subtree that holds one route is a leaf;
- a run of one or more levels in which the nodes would hold no prefix and one list or bitmap child is one skip node;
- every other subtree with two or more routes is a list or bitmap node of its level.

Node formats
------------

Skip nodes and 2-unit lists are specified here and not built yet. Until they are, a run of single-child levels is a chain of 4-unit lists with one entry each, deletes may leave gaps between list entries, and ``pys_lpm_pkg`` keeps the earlier layouts. Those have no skip flag and no size flags, count list bases in 4-unit lists (13 bits), place the list and bitmap fields above the list bases 1 to 8 bits lower than the tables below, and give every list 4 units.

Memory is counted in 64-bit units. A bank row holds 16 units and unit address a sits in row a[14:4] and column a[3:0]. A node of n units starts at a multiple of n and occupies units a to a+n-1, with unit k holding node bits [64k+63:64k]. Each format below is a packed struct in ``pys_lpm_pkg``.

.. list-table:: Node kinds
   :header-rows: 1

   * - Kind
     - Units
     - Struct
     - Use
   * - Bitmap
     - 16
     - ``bitmap_node_t``
     - nodes with 17 entries or more, and nodes that fell to 13 to 16 entries by deletes
   * - List
     - 4
     - ``list_node_t``
     - nodes with 2 to 16 entries
   * - Small list
     - 2
     - ``small_list_t``
     - lists in a 2-unit array (see Child arrays and results)
   * - Skip
     - 4
     - ``skip_node_t``
     - a run of 1 to 15 levels without prefixes above one list or bitmap node
   * - IPv4 leaf
     - 1
     - ``leaf4_t``
     - one IPv4 prefix below a branch
   * - IPv6 leaf
     - 4
     - ``leaf6_t``
     - one IPv6 prefix below a branch

The entries of a node are its prefixes and children together. A list grows into a bitmap node when an insert would give it a 17th entry, and a bitmap node is rebuilt as a list when a delete leaves it 12 entries or fewer. A node left with a single prefix or leaf child collapses into a leaf, together with the single-entry nodes and skip nodes above it. A node left with no prefix and a single list or bitmap child merges into a skip node. The update engine section gives the cases and the memory bound that the gap between the two thresholds allows.

A node pointer (``node_ptr_t``, 22 bits) holds a child code in [21:20], a stage in [19:15] and a unit address in [14:0]. The child codes are 0 none, 1 leaf, 2 list and 3 bitmap. Code list reaches a list of either size or a skip node. A skip node is told apart by its own flag, and the size of a list comes from the array that holds it.

.. list-table:: Root entry (``root_entry_t``, 65 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [64:43]
     - root pointer for key bit 0 set
   * - [42:21]
     - root pointer for key bit 0 clear
   * - [20:1]
     - next hop of the /0 route
   * - [0]
     - /0 route present

A root pointer is either none, a leaf, a level-0 bitmap node or a 4-unit element at level 0 (a list node or a skip node). A list under a root pointer is never 2-unit, because the root entry has no room for a size flag. The root table also has one valid flop per entry, cleared by reset. An entry whose flop is clear reads as all zero.

.. list-table:: Leaves
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - IPv4
     - [63:32]
     - prefix, host bits zero
   * - IPv4
     - [31:26]
     - length, 1 to 32
   * - IPv4
     - [19:0]
     - next hop
   * - IPv6
     - [255:128]
     - prefix, host bits zero
   * - IPv6
     - [127:120]
     - length, 1 to 128
   * - IPv6
     - [19:0]
     - next hop

A leaf matches a key when the first ``length`` bits of the prefix equal those of the key. Bits that the walk has already consumed are compared again, which is harmless and saves storing an offset.

.. list-table:: List node (``list_node_t``, 256 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [255]
     - skip flag, clear
   * - [254:246]
     - spare, zero
   * - [245:70]
     - 16 entries of 11 bits, entry k at [70+11k +: 11]
   * - [69]
     - ``list_small``, the node's list array holds 2-unit lists
   * - [68:54]
     - leaf array base, in units
   * - [53:40]
     - list array base, in pairs of units (units divided by 2)
   * - [39:29]
     - bitmap array base, in rows
   * - [28:24]
     - leaf array stage
   * - [23:19]
     - internal array stage, for list and bitmap children
   * - [18:0]
     - result base, an index into the result memory

A list entry is ``{is_child, code[1:0], value[7:0]}``. A prefix entry has ``is_child`` clear, code zero and the bitmap position in value. An entry with ``is_child`` clear and value zero is empty. A child entry has ``is_child`` set, the child code and the child index. A list with n entries holds them in slots 0 to n-1, in any order, and a node never holds two entries for the same position or the same index. Keeping the entries packed is what lets an array change its element size by a plain copy.

A 2-unit list (``small_list_t``, 128 bits) is the low half of the list format. Its bits [127:0] are laid out as in the table above, with entries 0 to 3 at [113:70] and bits [127:114] zero. Read as a list node whose bits [255:128] are zero, it has entries 4 to 15 empty and the skip flag clear, so one decoder serves both sizes. The low half of a 4-unit list with at most four entries is therefore a valid 2-unit list, and a 2-unit list padded with 128 zero bits is a valid 4-unit list.

.. list-table:: Skip node (``skip_node_t``, 256 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [255]
     - skip flag, set
   * - [254:147]
     - spare, zero
   * - [146:143]
     - count k of skipped levels, 1 to 15
   * - [142:23]
     - key bytes, the byte of level j at [135-8j +: 8] for j = 0 to 14
   * - [22]
     - ``target_small``, the target is a 2-unit list
   * - [21:0]
     - target pointer (``node_ptr_t``), code list or bitmap

A skip node at level L holds the key bytes of levels L to L+k-1 in their own byte positions and zero in the other 15-k bytes. The field is therefore an image of key bits 1 to 120 (bits [126:7] of the 128-bit key) masked to the skipped levels, and the lookup compares it with the key without a shift. Every skipped byte lies in key bits 1 to 120, because the target level L+k is at most 15. The target is a list or bitmap node at level L+k, never a leaf or another skip node, and L+k is at most 3 for IPv4 and 15 for IPv6. A skip node holds no prefix and has no result array.

A skip node is a 4-unit element. It sits in a 4-unit list array of its parent or under a root pointer, and an array that holds one is never 2-unit. Its target is a single node in a block of its own (a 2-unit or 4-unit list or a bitmap node) and belongs to no array of the parent.

What a skip node needs of placement:

- With the skip node in stage s, its target lies in a stage t with s+k <= t, and t lies within the stage limit of level L+k.
- The window of the group that holds the skip node counts it as a child in stage t-k+1, so a move of that group keeps s+k <= t.
- A split of the skip at level L+j re-creates levels in the stages between s and t. The new list node at level L+j goes in a stage from s+j to t-(k-j), and the shorter skip node below it in a stage from the new node's stage + 1 to t-(k-j-1). Both ranges are never empty because s+k <= t. Both lie within the limits of their levels, because the limit of level L+j is at least the limit of level L plus j up to stage 19, and s lies within the limit of level L.
- A merge keeps s+k <= t without any move, because every node and skip node of the merged run already took at least one stage per level.

.. list-table:: Bitmap node (``bitmap_node_t``, 1024 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [1023:961]
     - spare, zero
   * - [960:705]
     - internal bitmap, position p at bit 705+p, bit 705 unused and zero
   * - [704:193]
     - child codes, index i at [193+2i +: 2]
   * - [192:189]
     - ``list_small`` per quarter q, at bit 189+q
   * - [188:129]
     - leaf array base per quarter q, at [129+15q +: 15], in units
   * - [128:73]
     - list array base per quarter q, at [73+14q +: 14], in pairs of units
   * - [72:29]
     - bitmap array base per quarter q, at [29+11q +: 11], in rows
   * - [28:24]
     - leaf array stage
   * - [23:19]
     - internal array stage
   * - [18:0]
     - result base

The new fields take 3 of the 12 spare bits of the list format (the skip flag, ``list_small`` and one more bit of list base) and 8 of the 71 spare bits of the bitmap format (four flags and one more bit of each quarter's list base). The skip format uses 148 of its 256 bits. A list base of 14 bits in pairs of units addresses the whole bank of 32,768 units, which a 2-unit array needs because a trimmed block can start at any even unit.

Child arrays and results
------------------------

2-unit lists and skip nodes are specified in this section and not built yet. Until they are, every list array holds 4-unit lists.

The children of a node sit in arrays, one per child code, and within an array in increasing index. A bitmap node keeps a separate array per quarter of the index space (quarter q holds indices 64q to 64q+63), so no array holds more than 64 elements and the decode needs a popcount of at most 63 codes. A list node keeps one array per code.

For a child at index i with code c:

- bitmap node: ``rank`` is the number of indices j in the same quarter with j < i and code c, and the address is ``base(q, c) + rank * size(c)``;
- list node: ``rank`` is the number of child entries with code c and index below i, and the address is ``base(c) + rank * size(c)``.

Element sizes are 1 unit for an IPv4 leaf, 4 units for an IPv6 leaf, 2 or 4 units in a list array and 16 units for a bitmap node. The size of a list array is given by ``list_small`` of a list node, by ``list_small[q]`` of a bitmap node for quarter q, and by ``target_small`` of a skip node for its one target. The list base counts pairs of units, so the address of a list child is ``2 * list_base + rank * size``. Leaf children live in the node's leaf stage and list and bitmap children in its internal stage. A node has at most these two child stages.

A list is small when it holds at most four entries and no list or bitmap child. A list array is 2-unit when every element in it is a small list, and 4-unit when one element is a skip node or a list that is not small. That is the size a table loaded by inserts alone has, and the update engine keeps it except for the hysteresis described there, which can leave an array of small lists at 4 units after deletes. A small list in a 4-unit array is stored in 4-unit form with entries 4 to 15 empty. All lists of one array have the same size, so the rank still counts elements.

Keeping lists with list or bitmap children out of 2-unit arrays means that a delete which leaves a node with no prefix and one list or bitmap child always finds that node in a 4-unit slot, where the skip node that replaces it fits. A merge therefore never needs memory.

The next hops of a node's prefixes form one array in the result memory, in increasing bitmap position. The prefix at position p has its next hop at ``result_base + rank``, where rank is the number of the node's prefixes at positions below p. For a bitmap node that is the popcount of internal bitmap bits 1 to p-1.

Memory arithmetic
-----------------

The figures for skip nodes and 2-unit lists in this section are arithmetic on formats that are not built yet. The measured figures in the README are those of the current formats.

.. list-table::
   :header-rows: 1

   * - Memory
     - Geometry
     - Bits
   * - Node banks
     - 20 banks of 16 columns of 2,048 x 64
     - 40 Mbit
   * - Result memory
     - 8 lanes of 49,152 x 20
     - 7.5 Mbit
   * - Root table
     - 8,192 x 65, plus 8,192 valid flops
     - 0.53 Mbit

A lone IPv4 prefix below a branch costs one 8-byte leaf. A region with up to four prefixes and leaves costs a 16-byte list plus 2.5 bytes per prefix for its next hop, and a region with up to 16 entries a 32-byte list. A denser region costs a 128-byte bitmap node plus the next hops. A run of levels without prefixes above such a region costs one 32-byte skip node. Arrays are allocated at their exact size, in units for the banks and in pairs of entries for the result memory.

We chose a stride of 8 for every level because it keeps IPv4 to four levels and IPv6 to sixteen, which fits a 20-stage pipeline with room to spread nodes, and because the common lengths fall in the last row of a node. IPv6 is walked to full depth, with a leaf holding the whole 128-bit prefix below the last branch and a skip node standing for runs of single-child levels, so neither a lone /128 nor a deep pair of routes needs a chain of nodes.

The arithmetic behind the targets:

- Density at 16K IPv4 routes spread evenly over the address space: about 14K lone prefixes as 8-byte leaves, the rest in lists, and the level-0 and level-1 nodes above them. With exact-size arrays this comes to about 12.6 bytes per prefix, below the 16-byte target. With 4-unit lists only, regions holding exactly two prefixes are the expensive case at 18.5 bytes per prefix (a 32-byte list and two results). A 2-unit list brings such a region to 10.5 bytes per prefix.
- Capacity at 256K IPv4 routes: 40 Mbit of node memory is 20 bytes per route, and 393,216 result entries leave 131,072 entries beyond one per route for copy-on-write headroom and the reserve, enough for a table whose prefixes sit mostly in arrays.
- Capacity at 64K IPv6 routes: node memory gives 80 bytes per route. A lone prefix costs a 32-byte leaf, and a level of internal nodes may use five banks (1.25 MiB).

The table gives the node memory and result entries of the canonical trie of each table with the formats above, beside the same arithmetic with 4-unit lists and no skip nodes. Bytes count every node and leaf and every result entry at 2.5 bytes, with result arrays rounded up to pairs. Tables that the runs generate by name are taken as generated. The arithmetic with the earlier formats gives 10.88 and 12.98 bytes per prefix for ``density_bgp`` and ``density_even``, which measure 11.09 and 13.19, and 18.76 for the pair table, which ``review_pair_density`` measures at 18.76, so the measured tables lie within 0.21 bytes per prefix of the arithmetic.

.. list-table:: Arithmetic of the canonical trie
   :header-rows: 1

   * - Table
     - Run that measures it
     - Earlier formats
     - Skip nodes and 2-unit lists
     - Target
   * - BGP-like 16K IPv4 (``bgp-ipv4-16k``)
     - ``density_bgp``
     - 17,565 units, 10.88 bytes per prefix
     - 15,859 units (311 arrays of 2-unit lists, one skip node), 10.05 bytes per prefix
     - at most 16
   * - Evenly spread 16K IPv4 (``even-ipv4-16k``)
     - ``density_even``
     - 25,766 units, 12.98 bytes per prefix
     - 24,026 units (719 arrays of 2-unit lists), 12.13 bytes per prefix
     - for information
   * - 32 /9 blocks of 256 /17 regions with two prefixes each, 16,384 routes
     - ``review_pair_density`` (8 blocks, projected), ``capacity_pair_density``
     - 33,296 units, 18.76 bytes per prefix
     - 16,912 units, 10.76 bytes per prefix
     - at most 16
   * - 32,768 /64s below 2001:db8::/48, each with ::1/128 and ::2/128, 65,536 routes
     - ``review_ipv6_pairs`` (1,024 pairs, projected), ``capacity_ipv6_pairs``
     - 1,056,824 units, more than the 655,360 of all banks
     - 204,840 units, 27.5 bytes per route
     - every route loads
   * - 512 /9 blocks, each with 13 /17 regions of two /24s and one /17 region of six /24s, 16,384 routes
     - a density run of this table beside ``density_bgp``, to be added
     - 30,752 units, 17.52 bytes per prefix
     - 30,752 units, 17.52 bytes per prefix
     - listed limit

In the pair table each /9 block is one level-1 bitmap node (16 units) whose four quarter arrays hold 64 small lists of 2 units, 528 units and 256 result pairs for 512 routes, which is 10.75 bytes per prefix before the level-0 node. In the IPv6 pair table each pair costs a skip node at level 8 with k = 7 (4 units), a 2-unit list at level 15 and one result pair, 53 bytes for two routes. The 512 level-7 nodes are bitmap nodes of 64 skip nodes each. Levels 8 to 15 hold 196,608 units against the 393,216 units of stages 8 to 19. The level-8 skip nodes alone take 131,072 units, which is 80 percent of banks 8 to 12, the only banks that the level-8 limit allows, so their placement is the tight part of this profile.

The mixed table is a limit of the per-array size flag, and we keep it. The six-entry list makes its array of 14 lists 4-unit, so each /9 block costs a 4-unit level-1 list, 56 units of lists and 16 result pairs, 17.5 bytes per prefix against the 16-byte target. A table of that shape exceeds the density target. The BGP-like target does not depend on it. A density run of this table is to report its figure beside ``density_bgp``.

These are estimates. The measured figures are in the README, and the ones still missing are in its known-issues list.

Placement of nodes in stages
----------------------------

A node must sit in a later stage than its parent. A node at level L that can still get list or bitmap children is placed no later than stage 16+L for IPv4 and L+4 for IPv6, so a legal stage always exists for every level that can still lie below it. Leaf arrays may sit in any stage after their parent.

- A node's first leaf array goes to the emptiest bank after the node's own stage.
- A node's first list or bitmap array goes to the earliest legal bank that has at least 4,096 free units, or to the emptiest legal bank if none has.
- A copied array stays in its bank while that bank has room for it. While a node has children of a group, every array of that group shares one stage.
- When the copy of an array for an insert is refused in its bank, the whole group moves. A leaf group may move to any bank after the node. An internal group may move to any bank after the node, within the limit of its level and before the smallest child stage of the nodes in it, which the engine reads. Every array of the group is copied with its own edit, and the commit writes the node's new stage and bases.
- A standalone leaf under a root pointer goes to the emptiest bank, and a standalone level-0 node to the earliest bank with at least 4,096 free units.

Placing internal nodes early keeps deep levels free for the nodes below them, so one small early table cannot push a large later one into the last few banks.

The free units that the placement rules count include the tails of split blocks, and a tail only serves arrays smaller than the one it was cut from. A bank whose arrays have grown just past a power of two can therefore refuse their next copy while about a third of it is free (see Limits in the allocator section). The copy is then served by moving the group as described above.

Unit interfaces
---------------

The units meet on the structs of ``pys_lpm_pkg``. Every channel below is a valid and ready handshake in which a request, once valid, holds its value until it is taken, and valid never depends on ready.

Memory ports
~~~~~~~~~~~~

Each node bank, the root table and the result memory has a lookup port and an update port on one single-port array. A lookup read presented in cycle t returns its data in cycle t+1. The lookup side drives its read enable straight from a pipeline register, so the memory knows at the start of a cycle whether the lookup side uses it. An update request taken in cycle t is held in the wrapper's update register and performed in the first cycle from t+1 on in which the lookup side does not use that memory, with all its enabled columns or lanes in that one cycle. Its answer comes in the cycle after it was performed. The update port is ready when the register is empty or is being performed in that cycle. ``memories.rst`` gives the contract in full.

.. list-table:: Memory ports
   :header-rows: 1

   * - Memory
     - Lookup read
     - Update access
   * - Node bank
     - row (11 bits), returns the 1,024-bit row
     - row, 16 column enables, 1,024-bit data
   * - Root table
     - index (13 bits), returns the entry, zero when its valid flop is clear
     - index, entry; a write sets the valid flop
   * - Result memory
     - entry index (19 bits), returns the 20-bit next hop
     - row (16 bits), 8 lane enables, lane k in data bits [20k+19:20k]

Update access paths
~~~~~~~~~~~~~~~~~~~

Each memory has its own arbiter among the update engine, the array copier and that memory's allocator sequencer, so accesses to different memories are taken in the same cycle and a memory that the lookups are using holds up no other memory. Requests are ``upd_req_t`` records tagged by source, and each answer is an ``upd_rsp_t`` routed back by its tag, with the row data for a read. A write's answer means it has been performed. The engine and the copier each keep their outstanding requests in one memory at a time, so their answers arrive in request order. Nothing is taken in reset or in the first cycle after it. ``memories.rst`` has the ports and rules.

Allocator
~~~~~~~~~

An ``alloc_req_t`` asks for ``size`` units in one bank of the range ``stage_lo`` to ``stage_hi``, or for ``size`` entries in the result memory. The allocator chooses the bank by the policy, takes the smallest power-of-two block that holds the request and answers with one ``alloc_rsp_t``, in request order. The unused tail goes back to the free lists in the background. ``ok`` is clear only when no bank in the range has a large enough block after every tail and free that the allocator has taken for those memories has reached its lists, so a refusal does not depend on timing. Frees still held in the reclamation queue are not counted, which is why the engine waits for the allocator to go idle before its one retry. Result memory requests are rounded up to pairs. ``from_reserve`` is set in an answer whose block could be granted only because the request had ``reserve_ok`` set, and the engine then puts the array back so that the reserve is whole again before its next command.

A ``free_req_t`` returns a range that was allocated earlier, or a slice of one, which the allocator splits into aligned power-of-two blocks and merges with free buddies. A deferred free is held in the reclamation queue for at least the pipeline latency after it was queued, so the engine queues a block only once the commit that unlinked it has been performed. A free that is not deferred, for blocks that were never published, goes straight back. A full queue holds off ``free_req`` and never drops a block.

Array copier
~~~~~~~~~~~~

A ``copy_req_t`` copies an array of ``count`` elements of ``elem_size`` units from ``src_addr`` in bank ``src_stage`` to ``dst_addr`` in bank ``stage``, or of result entries in the result memory, with one element inserted at ``edit_index`` (taking its data from ``insert_data``), one removed at ``edit_index``, or none. The two banks are the same except when a group moves, and the source stage is ignored for the result memory. In one bank the ranges never overlap. The copier pulses done once every write of the copy has been performed, which is the engine's write fence.

2-unit lists add three things to the copier, which are specified and not built yet. An element size of 2 units is allowed. A copy can change the element size of a list array (``resize``): widening writes each 2-unit source element as a 4-unit element whose upper two units are zero, and narrowing writes the lower two units of each 4-unit source element. Both are exact because entries are packed and the 2-unit format is the low half of the 4-unit one. A fourth edit (``EDIT_REPLACE``) writes ``insert_data`` in place of the element at ``edit_index``, for a list that changes while its array is copied.

Commands and completions
~~~~~~~~~~~~~~~~~~~~~~~~

The command intake turns AXI4-Stream beats into ``cmd_t`` records, with the malformed flag set where the interface says so, and queues them for the engine. The engine answers each command with one ``cpl_t`` into the completion queue, which drives the completion port.

Unit sections
-------------

Each unit has its own section:

- ``lookup_pipeline.rst``: intake, root select, walk stages, best-match finish and result stage.
- ``memories.rst``: node banks, root table, result memory, update access bus and array copier.
- ``allocator.rst``: buddy allocators, placement and the reclamation queue.
- ``update_engine.rst``: the update algorithm for every case, publication and failure handling.
- ``command_path.rst``: command intake, completion queue and the APB4 port.
- ``registers.rst``: the APB4 register block.
- ``publication_model.rst``: the Murphi models of update publication and what they settled.
