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
- Capacity at 64K IPv6 routes: node memory gives 80 bytes per route, and a lone prefix costs a 32-byte leaf. How many banks a level of internal nodes gets depends on placement, which the profiles below work out.

These are estimates. The measured figures are in the README, and the ones still missing are in its known-issues list.

Capacity profiles
~~~~~~~~~~~~~~~~~

Every capacity profile must load in full through the update path. The node and unit counts below are those of the trie that the specification builds for each table loaded fresh. The banks, loads and windows come from the placement model (``make placement``), which replays each load in its order through the placement rule of the next section on buddy allocators with exact-size arrays, the reserve and group moves. The model has no lookups, no deletes and no reclamation delay, so its figures are estimates that the loads of ``make capacity`` must confirm. A bank holds 32,768 units. Windows are counted in banks, as the number of internal groups with that width.

.. list-table:: Summary, placement model
   :header-rows: 1
   :widths: 34 12 12 18 12 12

   * - Profile
     - Routes
     - Node units
     - Fullest bank
     - Internal moves
     - Rule replaced
   * - ``bgp-ipv4-256k`` in one VRF
     - 262,144
     - 216,647
     - 8, 22,440 (68 %)
     - 382
     - refused at 42,124
   * - ``bgp-ipv4-256k`` as 4,096 VRFs of 64
     - 262,144
     - 464,086
     - 1, 31,692 (97 %)
     - 0
     - placed
   * - ``hosts-ipv6``
     - 65,536
     - 324,816
     - 2, 26,256 (80 %)
     - 0
     - refused at 18,102
   * - ``customers-ipv6``
     - 65,536
     - 37,684
     - 7, 20,624 (63 %)
     - 62
     - placed
   * - ``aggregates-ipv6``
     - 65,536
     - 37,056
     - 5, 21,428 (65 %)
     - 48
     - placed
   * - 131,072 /24s after small tables in banks 0 to 15
     - 131,072
     - 134,233
     - 8, 29,768 (91 %)
     - 99
     - placed
   * - 131,072 IPv4 and 32,768 IPv6 over 1,024 VRFs
     - 163,840
     - 273,645
     - 0, 26,400 (81 %)
     - 963
     - refused at 48,753

The rule replaced is the earliest bank with 4,096 free units, as the model runs it. Its refusals of the one-VRF IPv4 table and of the host routes fall within 0.5 percent of the first no-memory that ``make capacity`` measured on the RTL (routes 42,124 and 18,023), which is why we trust the model for the comparison.

BGP-like IPv4 in one VRF
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 28 24

   * - Level
     - Nodes
     - Units
     - Banks
     - Windows
   * - 0
     - 2 bitmap
     - 32
     - 0
     -
   * - 1
     - 442 bitmap
     - 7,072
     - 4
     - 2 groups of 4
   * - 2
     - 40,585 list, 1,617 bitmap
     - 188,212
     - 5 to 18, 10,900 to 14,800 each, 22,440 in bank 8
     - 442 groups of 7 to 14, 351 of them 14
   * - 3
     - 403 list
     - 1,612
     - 12 and 17
     - 6 groups of 6 to 13
   * - leaves
     - 19,719 IPv4 leaves
     - 19,719
     - 9 to 19
     -

Bank 8 is where the level-2 groups of the level-1 nodes in bank 4 open, and they leave it as they grow. The 382 moves are about one insert in 700, and the largest reads 85 nodes.

BGP-like IPv4 as 4,096 VRFs of 64
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

VRF v holds routes 64v to 64v+63 of ``bgp-ipv4-256k`` in load order, so each VRF is a scattered sample of the whole table.

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 28 24

   * - Level
     - Nodes
     - Units
     - Banks
     - Windows
   * - 0
     - 8,167 bitmap, 25 list
     - 130,772
     - 0 to 3 full, 4,036 in bank 4
     -
   * - 1
     - 17,868 list
     - 71,472
     - 4 to 8
     - 7,359 groups of 7 to 17
   * - 2
     - 600 list, 2 bitmap
     - 2,432
     - 8 to 12
     - 569 groups of 7 to 14
   * - leaves
     - 259,410 IPv4 leaves
     - 259,410
     - 5 to 19, about 19,700 in banks 9 to 19
     -

This profile fills 71 percent of node memory, mostly with leaves, so the per-bank spread matters more than the windows. Banks 0 to 3 hold only standalone level-0 nodes, which never grow in place. A level-0 conversion needs a 16-unit block before the stages of the node's children, which the leaf gap keeps at least four banks wide.

IPv6 host routes
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 28 24

   * - Level
     - Nodes
     - Units
     - Banks
     - Windows
   * - 0
     - 1 bitmap
     - 16
     - 0
     -
   * - 1
     - 64 bitmap
     - 1,024
     - 1
     - 1 group of 1
   * - 2
     - 14,923 list
     - 59,692
     - 2 (26,068), 3 (14,152), 4 (13,024), 5 (6,448)
     - 64 groups, 56 of 3, 7 of 4, 1 of 2
   * - 3
     - 485 list
     - 1,940
     - 4 to 7
     - 478 groups of 1 to 5
   * - leaves
     - 65,536 IPv6 leaves
     - 262,144
     - 2 to 19, about 18,000 in banks 6 to 19
     -

The level-2 groups are the case the rule is built for. Their level-1 nodes are bitmap nodes, so each group reserves 2,048 units. Bank 2 holds 28 of them, because they were placed while their nodes were still lists, and their growth then closed the bank. The other 36 opened in banks 3 to 5, spending a spare stage on those paths only. Every level-2 group keeps a window of two to four banks, because the leaves and level-3 lists of its nodes go to admitting banks, which are the later ones.

IPv6 customers and aggregates
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 24 12 24 24

   * - Profile, level
     - Nodes
     - Units
     - Banks
     - Windows
   * - Customers, 0 to 5
     - 1 to 127 list per level
     - 820
     - 0 to 5, one level each
     - 1 each
   * - Customers, 6
     - 256 bitmap
     - 4,096
     - 6
     - 127 groups, 110 of 1, 17 of 2 to 4
   * - Customers, 7
     - 8,192 list of 8 /64s
     - 32,768
     - 7 (20,624), 8 to 11 (2,860 to 3,544)
     - 256 groups of 5
   * - Aggregates, 0 to 3
     - 1 to 16 list per level
     - 192
     - 0 to 3, one level each
     - 1 each
   * - Aggregates, 4
     - 256 bitmap
     - 4,096
     - 4
     - 16 groups of 1
   * - Aggregates, 5
     - 8,192 list of 8 /48s
     - 32,768
     - 5 (21,428), 6 to 9 (2,244 to 4,444)
     - 256 groups of 5

These profiles spend no spare stage above their dense level, so the level with 32,768 units of lists keeps all five banks of its window, as the first review required. The groups of one bank that cannot leave are groups of chain and list nodes of at most 64 units.

Large IPv4 table after small early tables
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Three VRFs of six IPv6 /128 pairs put a chain of 16 lists in each of banks 0 to 15, and 10.0.0.0/8 with 10.1.2.0/24 add a small IPv4 table. The large table is 131,072 /24s, four in every /17 below 0.0.0.0/1.

.. list-table::
   :header-rows: 1
   :widths: 10 26 12 28 24

   * - Level
     - Nodes
     - Units
     - Banks
     - Windows
   * - 0
     - 1 bitmap
     - 16
     - 0
     -
   * - 1
     - 128 bitmap
     - 2,048
     - 4
     - 1 group of 4
   * - 2
     - 32,768 list of four /24s
     - 131,072
     - 5 to 18, 5,120 to 9,216 each, 29,696 in bank 8
     - 128 groups of 14

Each level-2 group reaches 1,024 units. They open in bank 8 and 99 of them move out, the largest reading 174 nodes.

IPv4 and IPv6 over 1,024 VRFs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

VRF v holds routes 128v to 128v+127 of ``bgp-ipv4-256k`` in load order and the 32 /64 routes of four customers of ``customers-ipv6`` (the routes 64v to 64v+31 of that profile in address order), all shuffled together.

.. list-table::
   :header-rows: 1
   :widths: 16 24 12 24 24

   * - Family, level
     - Nodes
     - Units
     - Banks
     - Windows
   * - IPv4, 0
     - 2,048 bitmap
     - 32,768
     - 0 and 1
     -
   * - IPv4, 1
     - 16,128 list
     - 64,512
     - 1 to 6, 10 to 12
     - 2,048 groups of 4 to 16
   * - IPv4, 2
     - 666 list, 12 bitmap
     - 2,856
     - 5 to 15
     - 650 groups of 6 to 17
   * - IPv4, leaves
     - 128,237 IPv4 leaves
     - 128,237
     - 2 to 19
     -
   * - IPv6, 0 to 5
     - 1,024 list per level
     - 24,576
     - 0 to 5, one level each
     - 1,024 chain groups of 1 per level
   * - IPv6, 6
     - 1,078 list
     - 4,312
     - 6
     - 1,024 groups of 1 to 3
   * - IPv6, 7
     - 4,096 list of 8 /64s
     - 16,384
     - 7 to 9
     - 1,078 groups of 5

The IPv6 chains of levels 1 to 5 hold one node per group and reserve nothing. A variant with 32 scattered /64s of the customer profile in each VRF needs 306,252 IPv6 units. 171,280 of them are list nodes of levels 1 to 6, mostly chains of single-entry lists, which must sit in stages 1 to 10. The model refuses it at route 96,893 of 163,840 with 20 stages and at route 144,438 with 21. It depends on skip nodes and is not one of the required loads.

Second table after churn
^^^^^^^^^^^^^^^^^^^^^^^^

Two copies of ``bgp-ipv4-16k`` take 35,130 units, about 5 percent of node memory, in the shape of the one-VRF BGP table above: 2 level-0 bitmap nodes, 333 level-1 lists and 108 level-1 bitmap nodes, 2,666 level-2 lists and 81 level-2 bitmap nodes per table. The model does not replay deletes, so this profile has no model figure. Its three refusals under the rule replaced were conversions of full level-2 lists whose level-1 parent's bitmap array had to grow, or list array shrink, in bank 2 of split tails, with no move for a conversion. Under the new rule the level-2 groups have windows of at least four banks, and a conversion moves the parent's internal group on either refusal (update engine section).

IPv6 host pairs
^^^^^^^^^^^^^^^

For the record, 32,768 /64s below 2001:db8::/48 with two /128s each, with 2000::/3 down to 2001:db8::/48 loaded first, need skip nodes. With them a pair costs a level-8 skip node and a level-15 list, 131,072 units at each of the two levels, in 512 groups of 256 units under 512 level-7 bitmap nodes in stage 7. Levels 0 to 7 take stages 0 to 7, because the admission test never fails there. The skips then have stages 8 to 12 and their targets stages 15 to 19, so each set of five banks is 80 percent full. Every level-8 group reserves 2,048 units, which closes each bank to new groups after 15, so the rest open by largest spare and spread evenly. A level-8 group in bank s whose nearest target is in stage s+7 can move only within stages 8 to s, so a group that opens in bank 8 has one bank unless targets are placed later than the earliest stage they may take.

Placement of nodes in stages
----------------------------

A node must sit in a later stage than its parent. A node at level L that can still get list or bitmap children is placed no later than the limit of its level, stage 16+L for IPv4 and L+4 for IPv6, so a legal stage always exists for every level that can still lie below it. Leaf arrays may sit in any stage after their node.

Groups and windows
~~~~~~~~~~~~~~~~~~

The arrays of a node form two groups, and every array of a group sits in the group's one stage: the leaf group (the leaf arrays) and the internal group (the list and bitmap arrays). A group grows in its own bank, and when its bank refuses a copy it moves whole to another bank of its window.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group of node N
     - Window
   * - Leaf group
     - N's stage + 1 to 19
   * - Internal group, holding nodes of level l
     - N's stage + 1 to the lower of limit(l) and the smallest child stage of the nodes in the group minus 1

The smallest child stage counts the leaf and internal stages of every node in the group that has children of that kind. Once skip nodes exist, a skip node with k skipped levels and its target in stage t counts as a child in stage t-k+1, so a move never takes the stages that a later split of the skip needs.

A group whose window is one bank can only grow where it is. The rule below keeps windows wide where the stage limits allow it, and keeps a bank from filling with groups that cannot leave.

Headroom and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~

Every bank keeps three figures for placement. The allocator section gives the counters behind them.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Figure
     - Definition
   * - Usable headroom U
     - Free units in blocks of order 6 (64 units) or more, less one reserve block of 1,024 units, and zero when that is negative. Tails below order 6 and the reserve never count.
   * - Reservation R
     - 2,048 units for every IPv6 internal group in the bank whose node is a bitmap node, and 64 units for every one whose node is a list with two or more entries. A chain node (a list whose one entry is a list or bitmap child) and every IPv4 group reserve nothing.
   * - Spare S
     - U - R, which can be negative

A bank admits a new block of n units for a group with reservation r when S >= r + n. A bank whose spare has been taken by its residents therefore takes no new group, and its residents grow into the headroom they reserved. The reservation is what a group may still need: a bitmap node's internal group can reach 256 lists (1,024 units), and its quarter copies need a second block while the old one is still held, so we reserve twice that. A list node's group holds at most 16 lists. A chain node's group holds exactly one node and grows only when the chain node gets a second entry, which makes it a list that reserves.

IPv4 groups reserve nothing, because the gap of the rules below normally gives every IPv4 group a window of at least four banks, and such a group leaves a full bank instead of waiting for room in it. IPv4 blocks still obey the admission test, so they do not take the headroom that IPv6 groups have reserved.

Rules
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Block
     - Policy
     - Stages, preferred first
   * - A node's first list or bitmap array
     - ``PLACE_EARLY``
     - node stage + g to limit(child level), then from node stage + 1
   * - A node's first leaf array
     - ``PLACE_EMPTY``
     - node stage + g to 19, then from node stage + 1
   * - Standalone level-0 node, and the bitmap node of a level-0 conversion
     - ``PLACE_EARLY``
     - 0 to limit(0), and before every child stage of the node
   * - Standalone leaf under a root pointer
     - ``PLACE_EMPTY``
     - 0 to 19
   * - Copy of an array of a group that holds elements
     - exact
     - the group's stage
   * - Group that moves
     - ``PLACE_ROOM``
     - the group's window

The gap g is 4 for IPv4 and 1 for IPv6. The policies are:

- ``PLACE_EARLY`` takes the earliest admitting bank from the preferred stage, then the earliest admitting bank from the low stage.
- ``PLACE_EMPTY`` takes the admitting bank with the most free units from the preferred stage, then from the low stage.
- When no bank admits, both take the bank with the largest spare that can hold the block. ``PLACE_ROOM`` always does this.
- Ties go to the lower stage.

IPv4 has 16 stages to spare on a path of four levels. A gap of 4 at levels 0 to 2 puts a level-3 group no later than stage 12 for a level-0 node in stage 0, well within the limit. Because a group's nodes place their own children at least four stages on, an IPv4 group can normally move anywhere from its node's stage + 1 to its own stage + 3. Leaf arrays keep the gap as well. A leaf array right after its node would cap the window of the group that holds the node at that node's own stage, and at level 0 it would leave a conversion only the stages before it. The banks a gap skips are not wasted. They take the level-0 nodes and leaves of other tables, IPv6 nodes, and the groups that move down into their windows.

IPv6 has only four spare stages on a path of sixteen levels, and a fixed gap per level fails one profile or another. Spent on levels 1 to 6 it pins levels 7 to 14 to one bank each. Spent nowhere, it leaves the level-2 groups of 64K random /128s in the bank after their level-1 nodes. The IPv6 rule spends a spare stage only where the bank after the node does not admit the new group, which happens when that bank's residents have reserved its headroom or it has none left. IPv6 leaf arrays take no gap, so that the leaves of deep nodes can still use the stages just after them.

A copied array asks for its group's stage exactly. When that bank refuses it on an insert, the group moves to the bank of its window with the largest spare that can hold the refused array, and every other array of the group follows it with its own edit (update engine section, Moving a copied array). Only inserts move groups.

Stage count
~~~~~~~~~~~

We keep 20 stages and the latency of 46 cycles. With 20 stages the placement model places in full every IPv6 profile of the memory arithmetic that does not depend on skip nodes. The one IPv6 load that is not, 32 scattered /64s per VRF, is not placed with a 21st stage either, because its chains of single-entry lists fill the early banks whatever the limits. Skip nodes remove those chains. A 21st stage would cost two cycles of latency for no profile.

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

An ``alloc_req_t`` asks for ``size`` units in one bank of the range ``stage_lo`` to ``stage_hi``, or for ``size`` entries in the result memory. ``stage_pref`` is the preferred low stage and ``resv`` the reservation class of the group that a new block opens, both used by the admission test. The allocator chooses the bank by the policy, takes the smallest power-of-two block that holds the request and answers with one ``alloc_rsp_t``, in request order. The unused tail goes back to the free lists in the background. ``ok`` is clear only when no bank in the range has a large enough block after every tail and free that the allocator has taken for those memories has reached its lists, so a refusal does not depend on timing. Frees still held in the reclamation queue are not counted, which is why the engine waits for the allocator to go idle before its one retry. Result memory requests are rounded up to pairs. ``from_reserve`` is set in an answer whose block could be granted only because the request had ``reserve_ok`` set, and the engine then puts the array back so that the reserve is whole again before its next command.

A ``group_update_t`` tells the allocator that an IPv6 internal group in one bank changed its reservation class (none, list or bitmap), because it opened, moved, emptied, or its node converted, shrank or gained or lost its second entry. The engine sends them after the commit of the command that caused them. They change only the bank choice of later requests.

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
