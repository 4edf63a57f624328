Paysandu-LPM specification
==========================

Paysandu-LPM keeps one multibit trie of stride 8 per table and walks it with a fixed pipeline of 20 stages, each with its own node bank. A lookup reads at most one node per stage and leaves exactly 46 cycles after it arrived. Route changes are built in free memory by the update engine and published by a single write, so a lookup sees either the old table or the new one. The ports and the behaviour seen at them are in ``interface.rst``. This document covers the data structure and the units.

Trie geometry
-------------

Keys are 128 bits, most significant bit first. An IPv4 address occupies the top 32 bits and the rest are zero. Bit i of a key below means the i-th bit counted from the most significant end, starting at 0.

Each table has a root entry, indexed by {family, VRF}, that holds the /0 route and two root pointers selected by key bit 0. A node at level L is entered with bits 0 to 8L already consumed. It holds the prefixes of lengths 8L+1 to 8L+8 and has up to 256 children indexed by the key byte of its level, bits 8L+1 to 8L+8 (bit 128 reads as zero). IPv4 uses levels 0 to 3 and IPv6 levels 0 to 15. With this offset the common lengths /8, /16, /24, /32, /48, /64 and /128 land in the last row of a node.

Inside a node, a prefix of relative length r (0 to 7) is placed at bitmap position ``pos = 2**r + top r bits of the key byte``, which runs from 1 to 255. For a given key byte the candidate positions are ``prefix_pos(kbyte, r)`` for r = 0 to 7, and the longest match is the largest r whose position is present. Its length is 8L+1+r.

Children are exactly one level below their parent. The only path compression is in leaves, which carry the whole prefix and are compared over its length.

Node formats
------------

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
     - nodes with 2 to 16 entries, or one list or bitmap child
   * - IPv4 leaf
     - 1
     - ``leaf4_t``
     - one IPv4 prefix below a branch
   * - IPv6 leaf
     - 4
     - ``leaf6_t``
     - one IPv6 prefix below a branch

The entries of a node are its prefixes and children together. A list grows into a bitmap node when an insert would give it a 17th entry, and a bitmap node is rebuilt as a list when a delete leaves it 12 entries or fewer. A node left with a single prefix or leaf child collapses into a leaf, together with the single-entry nodes above it. The update engine section gives the cases and the memory bound that the gap between the two thresholds allows.

A node pointer (``node_ptr_t``, 22 bits) holds a child code in [21:20], a stage in [19:15] and a unit address in [14:0]. The child codes are 0 none, 1 leaf, 2 list and 3 bitmap.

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

A root pointer is either none, a leaf, or a level-0 list or bitmap node. The root table also has one valid flop per entry, cleared by reset. An entry whose flop is clear reads as all zero.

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
   * - [255:244]
     - spare, zero
   * - [243:68]
     - 16 entries of 11 bits, entry k at [68+11k +: 11]
   * - [67:53]
     - leaf array base, in units
   * - [52:40]
     - list array base, in lists (units divided by 4)
   * - [39:29]
     - bitmap array base, in rows
   * - [28:24]
     - leaf array stage
   * - [23:19]
     - internal array stage, for list and bitmap children
   * - [18:0]
     - result base, an index into the result memory

A list entry is ``{is_child, code[1:0], value[7:0]}``. A prefix entry has ``is_child`` clear, code zero and the bitmap position in value. An entry with ``is_child`` clear and value zero is empty. A child entry has ``is_child`` set, the child code and the child index. Entries may sit in any slot, and a node never holds two entries for the same position or the same index.

.. list-table:: Bitmap node (``bitmap_node_t``, 1024 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - [1023:953]
     - spare, zero
   * - [952:697]
     - internal bitmap, position p at bit 697+p, bit 697 unused and zero
   * - [696:185]
     - child codes, index i at [185+2i +: 2]
   * - [184:125]
     - leaf array base per quarter q, at [125+15q +: 15], in units
   * - [124:73]
     - list array base per quarter q, at [73+13q +: 13], in lists
   * - [72:29]
     - bitmap array base per quarter q, at [29+11q +: 11], in rows
   * - [28:24]
     - leaf array stage
   * - [23:19]
     - internal array stage
   * - [18:0]
     - result base

Child arrays and results
------------------------

The children of a node sit in arrays, one per child code, and within an array in increasing index. A bitmap node keeps a separate array per quarter of the index space (quarter q holds indices 64q to 64q+63), so no array holds more than 64 elements and the decode needs a popcount of at most 63 codes. A list node keeps one array per code.

For a child at index i with code c:

- bitmap node: ``rank`` is the number of indices j in the same quarter with j < i and code c, and the address is ``base(q, c) + rank * size(c)``;
- list node: ``rank`` is the number of child entries with code c and index below i, and the address is ``base(c) + rank * size(c)``.

Element sizes are 1 unit for an IPv4 leaf, 4 units for an IPv6 leaf or a list node and 16 units for a bitmap node. Leaf children live in the node's leaf stage and list and bitmap children in its internal stage. A node has at most these two child stages.

The next hops of a node's prefixes form one array in the result memory, in increasing bitmap position. The prefix at position p has its next hop at ``result_base + rank``, where rank is the number of the node's prefixes at positions below p. For a bitmap node that is the popcount of internal bitmap bits 1 to p-1.

Memory arithmetic
-----------------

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

A lone IPv4 prefix below a branch costs one 8-byte leaf. A region with up to 16 entries costs a 32-byte list node plus 2.5 bytes per prefix for its next hop. A denser region costs a 128-byte bitmap node plus the next hops. Arrays are allocated at their exact size, in units for the banks and in pairs of entries for the result memory.

We chose a stride of 8 for every level because it keeps IPv4 to four levels and IPv6 to sixteen, which fits a 20-stage pipeline with room to spread nodes, and because the common lengths fall in the last row of a node. IPv6 is walked to full depth, with a leaf holding the whole 128-bit prefix below the last branch, so a lone /128 never needs a chain of nodes.

The arithmetic behind the targets:

- Density at 16K IPv4 routes spread evenly over the address space: about 14K lone prefixes as 8-byte leaves, the rest in lists, and the level-0 and level-1 nodes above them. With exact-size arrays this comes to about 12.6 bytes per prefix, below the 16-byte target. Regions holding exactly two prefixes are the expensive case at 18.5 bytes per prefix (a 32-byte list and two results), so a BGP-like table meets the target only while such pairs stay a minority.
- Capacity at 256K IPv4 routes: 40 Mbit of node memory is 20 bytes per route, and 393,216 result entries leave 131,072 entries beyond one per route for copy-on-write headroom and the reserve, enough for a table whose prefixes sit mostly in arrays.
- Capacity at 64K IPv6 routes: node memory gives 80 bytes per route. A lone prefix costs a 32-byte leaf, and a level of internal nodes may use five banks (1.25 MiB).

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

Each node bank, the root table and the result memory has a lookup port and an update port on one single-port array. A lookup read presented in cycle t returns its data in cycle t+1. The lookup side drives its read enable straight from a pipeline register, so the memory knows at the start of a cycle whether the lookup side uses it. An update request taken in cycle t is held in the wrapper's update register and performed in the first cycle from t+1 on in which the lookup side does not use that memory, with all its enabled columns or lanes in that one cycle. Its answer comes in the cycle after it was performed. The update port is ready when the register is empty or is being performed in that cycle. The request is taken either from the bus row, which every memory shares, or from the memory's own link port, as its grant says. ``memories.rst`` gives the contract in full.

.. list-table:: Memory ports
   :header-rows: 1

   * - Memory
     - Lookup read
     - Update access
   * - Node bank
     - row (11 bits), returns the 1,024-bit row
     - bus row: row, 16 column enables, 1,024-bit data. Link port: row, column enable, 64-bit link word
   * - Root table
     - index (13 bits), returns the entry, zero when its valid flop is clear
     - bus row: index, entry. A write sets the valid flop
   * - Result memory
     - entry index (19 bits), returns the 20-bit next hop
     - bus row: row (16 bits), 8 lane enables, lane k in data bits [20k+19:20k]. Link port: row, two lane enables, 40-bit link pair

Update access paths
~~~~~~~~~~~~~~~~~~~

The update engine and the array copier share one bus row (``upd_bus_t``), which carries at most one of their requests per cycle to every memory. Each allocator sequencer reaches its own memory over a 64-bit link path (``upd_link_t``). The row belongs to the engine or the copier in each cycle, by a flop that passes it to the other one when that one has a request and the owner is taken or has none. Every memory picks between the row owner's request, when it is aimed there, and its allocator sequencer in round-robin order, and gets its own grant, which names the source and says whether the request comes from the bus row or the link path. Allocator accesses to different memories are therefore taken in the same cycle as each other and as one engine or copier access, and a memory that the lookups are using holds up no other memory.

The masters keep their ``upd_req_t`` requests, tagged by source, and each answer is an ``upd_rsp_t`` routed back by its tag, with the row data for a read. A write's answer means it has been performed. The engine and the copier each keep their outstanding requests in one memory at a time, so their answers arrive in request order. An allocator sequencer is taken within three ready cycles of its memory, the row owner within two in which the one-memory rule lets it go, and a master without the row gets it after at most one take of the other. Nothing is taken in reset or in the first cycle after it. ``memories.rst`` has the ports and rules.

Allocator
~~~~~~~~~

An ``alloc_req_t`` asks for ``size`` units in one bank of the range ``stage_lo`` to ``stage_hi``, or for ``size`` entries in the result memory. The allocator chooses the bank by the policy, takes the smallest power-of-two block that holds the request and answers with one ``alloc_rsp_t``, in request order. The unused tail goes back to the free lists in the background. ``ok`` is clear only when no bank in the range has a large enough block after every tail and free that the allocator has taken for those memories has reached its lists, so a refusal does not depend on timing. Frees still held in the reclamation queue are not counted, which is why the engine waits for the allocator to go idle before its one retry. Result memory requests are rounded up to pairs. ``from_reserve`` is set in an answer whose block could be granted only because the request had ``reserve_ok`` set, and the engine then puts the array back so that the reserve is whole again before its next command.

A ``free_req_t`` returns a range that was allocated earlier, or a slice of one, which the allocator splits into aligned power-of-two blocks and merges with free buddies. A deferred free is held in the reclamation queue for at least the pipeline latency after it was queued, so the engine queues a block only once the commit that unlinked it has been performed. A free that is not deferred, for blocks that were never published, goes straight back. A full queue holds off ``free_req`` and never drops a block.

Array copier
~~~~~~~~~~~~

A ``copy_req_t`` copies an array of ``count`` elements of ``elem_size`` units from ``src_addr`` in bank ``src_stage`` to ``dst_addr`` in bank ``stage``, or of result entries in the result memory, with one element inserted at ``edit_index`` (taking its data from ``insert_data``), one removed at ``edit_index``, or none. The two banks are the same except when a group moves, and the source stage is ignored for the result memory. In one bank the ranges never overlap. The copier pulses done once every write of the copy has been performed, which is the engine's write fence.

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
