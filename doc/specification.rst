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

A skip node in stage s has its target in a stage t with s+k <= t <= limit(L+k), where limit(l) is the stage limit of level l (Placement of nodes in stages). The placement rules keep this as follows:

- A new target, and a target rebuilt in a new block, goes in a stage from s+k to the lower of limit(L+k) and each of its child stages minus 1. A rebuilt target prefers its old stage. A new one above the last level of its family goes as early as admission allows, and one at the last level as late (Placement of nodes in stages).
- The window of the group that holds the skip node counts it as a child in stage t-k+1, so a move of that group keeps s+k <= t.
- A split at level L+j places the new list node N in a stage n from s+j to t-(k-j), and the lower skip node S2 in a stage from n+1 to t-(k-j-1). Both ranges are never empty, because s+k <= t. The upper skip (count j) then has s+j <= n, and S2 (count k-j-1) lies at most k-j-1 stages before t. Both lie within the limits of their levels, because the limits grow by one stage per level in both families (16+l and l+4, never above 19), so t <= limit(L+k) gives t-(k-j) <= limit(L+j).
- A merge keeps s+k <= t without any move, because every node and skip node of the merged run already took at least one stage per level.

Every rule therefore leaves a legal stage for every level that a later split can re-create.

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

Keeping lists with list or bitmap children out of 2-unit arrays means that a delete which leaves a list node with no prefix and one list or bitmap child always finds that node in a 4-unit slot, where the skip node that replaces it fits. The merge of a list node therefore needs no memory. A bitmap node that merges takes one new 4-unit element (update engine section, Merge on delete).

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
- Capacity at 64K IPv6 routes: node memory gives 80 bytes per route, and a lone prefix costs a 32-byte leaf. How many banks a level of internal nodes gets depends on placement, which the profiles below work out.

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

In the pair table each /9 block is one level-1 bitmap node (16 units) whose four quarter arrays hold 64 small lists of 2 units, 528 units and 256 result pairs for 512 routes, which is 10.75 bytes per prefix before the level-0 node. In the IPv6 pair table each pair costs a skip node at level 8 with k = 7 (4 units), a 2-unit list at level 15 and one result pair, 53 bytes for two routes. The 512 level-7 nodes are bitmap nodes of 64 skip nodes each. The binding limit is level 8. Its skip nodes may only use banks 8 to 12, which hold 158,720 units after one 1,024-unit reserve block each. The 131,072 units of level-8 skip nodes and the 8,192 units of level-7 bitmap nodes, which may share those banks, fill 87.7 percent of them. The level-15 lists take 65,536 units of banks 15 to 19 (41 percent), and levels 8 to 15 together take half of stages 8 to 19.

``review_ipv6_pairs`` loads 1,024 pairs and projects the units of each level to 32,768 pairs. It passes when the projected level-8 and level-7 nodes fit in 158,720 units (banks 8 to 12 less their reserves) and the projected level-15 nodes fit in the same figure for banks 15 to 19.

The mixed table is a limit of the per-array size flag, and we keep it. The six-entry list makes its array of 14 lists 4-unit, so each /9 block costs a 4-unit level-1 list, 56 units of lists and 16 result pairs, 17.5 bytes per prefix against the 16-byte target. A table of that shape exceeds the density target. The BGP-like target does not depend on it. A density run of this table is to report its figure beside ``density_bgp``.

These are estimates. The measured figures are in the README, and the ones still missing are in its known-issues list.

Capacity profiles
~~~~~~~~~~~~~~~~~

Every capacity profile must load in full through the update path. The figures below come from the placement model (``make placement``), which replays each load in its order through the placement rule of the next section on buddy allocators with exact-size arrays, the reserve and group moves. The model builds the canonical trie of this section for each table loaded fresh, with skip nodes and 2-unit lists, and places their blocks by the rows of the placement rules marked for skip nodes. Loaded alone, the three IPv4 tables of the arithmetic above take exactly the node units given there, in both formats (15,859, 24,026 and 16,912 units, and 17,565, 25,766 and 33,296 in the earlier formats), which checks the model's canonical form. It frees a command's old blocks only after the command, copies an array for every removal that is not at its end, moves both groups of a node in one command and restarts the moves of a command as the update engine does. It has no lookups, no deletes and no reclamation delay, so it never merges or narrows on a delete, and its figures are estimates that the loads of ``make capacity`` must confirm. A bank holds 32,768 units.

By default the model pops every free list at its lowest address, which packs blocks low in a bank and keeps its high blocks whole. With ``--list-heads`` it follows the allocator section instead: a list pops the block pushed last, a range goes back cut from its high end, and every bank holds ready blocks of orders 0, 2 and 4. ``make placement`` replays ``hosts-ipv6``, four more tables of 65,536 random /128s (``hosts-ipv6-2`` to ``hosts-ipv6-5``), ``customers-ipv6`` and ``aggregates-ipv6`` that way in both formats and fails when one of them is not placed in full. With the leaf gap of 2 that the rule had for IPv6 nodes under a bitmap node (``--narrow-leaf-gap``), that replay of ``hosts-ipv6`` in the earlier formats is refused at route 30,010, against route 30,258 in ``capacity_hosts``, with bank 3 holding free blocks of 74x2 75x3 82x4 98x5 76x6 11x7 1x8 1x9 1x10 by order. The ten replays of the five host tables in both formats are all refused, between routes 29,206 and 47,457. Only these five random host tables were tried for the gap of 5. A sixth (``hosts-ipv6-15``), which ``make placement`` replays with skip nodes under ``--list-heads`` and reports without failing, was refused at route 56,653 by a level-1 group with a window of banks 2 and 3, while banks 4 to 6 were mostly free, and is placed in full since IPv6 skip targets under a bitmap node start at s+k+1. ``make placement`` replays these six random tables in that mode. Tables ``hosts-ipv6-6`` to ``hosts-ipv6-14`` were placed in single runs of the model before that change of the targets. ``make placement`` also replays the other required loads with ``--list-heads`` and reports them without failing. In the earlier formats the 4,096-VRF IPv4 table is refused at route 251,236 of 262,144 and case F3 at route 249,436 of 253,952, in both by a level-0 group with a window of one bank, and with skip nodes the IPv6 pair load is refused at route 54,386 of 65,536 by a level-7 group with a window of two banks. These loads have no fix yet.

The model keeps the earlier formats selectable (``--old-formats``), and ``make placement`` runs both. The earlier-format figures below are those of that run. It also keeps the skip rows that the current ones replaced (``--late-targets``, new targets in the last two stages of their level and the lower skip of a split placed early), and ``make placement`` replays the IPv6 profiles and the review cases through them. ``make placement`` exits non-zero when a required load is not placed in full with 20 stages under the rule of the next section, in either format.

.. list-table:: Summary, placement model (``make placement``)
   :header-rows: 1
   :widths: 24 9 10 14 8 8 15 12

   * - Profile
     - Routes
     - Node units
     - Fullest bank
     - Internal moves
     - Leaf moves
     - Earlier formats, node units and fullest bank
     - Rule replaced, earlier formats
   * - ``bgp-ipv4-256k`` in one VRF
     - 262,144
     - 216,543
     - 8, 22,488 (69 %)
     - 327
     - 2
     - 216,647, bank 8 (71 %)
     - refused at 42,124
   * - ``bgp-ipv4-256k`` as 4,096 VRFs of 64
     - 262,144
     - 428,986
     - 1, 31,644 (97 %)
     - 0
     - 0
     - 464,086, bank 2 (97 %)
     - placed
   * - ``hosts-ipv6``
     - 65,536
     - 323,846
     - 3, 27,900 (85 %)
     - 34
     - 1
     - 324,816, bank 3 (85 %)
     - refused at 18,115
   * - ``customers-ipv6``
     - 65,536
     - 37,644
     - 7, 21,480 (66 %)
     - 83
     - 0
     - 37,684, bank 7 (64 %)
     - placed
   * - ``aggregates-ipv6``
     - 65,536
     - 37,000
     - 5, 21,324 (65 %)
     - 84
     - 0
     - 37,056, bank 5 (65 %)
     - placed
   * - 131,072 /24s after small tables in banks 0 to 15
     - 131,072
     - 67,725
     - 8, 31,232 (95 %)
     - 67
     - 10
     - 134,233, bank 8 (88 %)
     - placed
   * - 131,072 IPv4 and 32,768 IPv6 over 1,024 VRFs
     - 163,840
     - 223,751
     - 4, 23,527 (72 %)
     - 166
     - 51
     - 273,645, bank 0 (67 %)
     - refused at 48,753
   * - 32,768 IPv6 /128 pairs after their aggregates
     - 65,536
     - 204,856
     - 18, 31,682 (97 %)
     - 0
     - 0
     - not replayed, 1,056,824 units by the arithmetic above
     - not replayed

Every required profile is placed in full with skip nodes and 2-unit lists, and none needs a restart. Under the replaced skip rows (``--late-targets``) the IPv6 pairs are refused at route 15,858 of 65,536, and the other profiles are placed. The rule replaced is the earliest bank with 4,096 free units, as the model runs it. Its refusals of the one-VRF IPv4 table and of the host routes fall within about 0.5 percent of the first no-memory that ``make capacity`` measured on the RTL (routes 42,124 and 18,023), which is why we trust the model for the comparison.

.. list-table:: Windows of the dense levels, placement model (``make placement``)
   :header-rows: 1
   :widths: 28 12 26 34

   * - Profile
     - Level
     - Banks holding the level
     - Internal groups by window width
   * - ``bgp-ipv4-256k`` in one VRF
     - 2
     - 2 to 18
     - 442 of 4 to 17 banks, 142 of them of 17
   * - ``bgp-ipv4-256k`` as 4,096 VRFs of 64
     - 1
     - 1 to 8
     - 1 of 4 banks, 1 of 5, the rest of 7 or more, 1,769 of them of 7
   * - ``hosts-ipv6``
     - 2
     - 2 to 5
     - 15 of 2 banks, 45 of 3, 4 of 4
   * - ``hosts-ipv6``
     - 3
     - 4 to 7
     - 44 of 2 banks, 315 of 3, 105 of 4
   * - ``customers-ipv6``
     - 7
     - 7 to 11
     - 256 of 5 banks
   * - ``aggregates-ipv6``
     - 5
     - 5 to 9
     - 256 of 5 banks
   * - 131,072 /24s after small tables
     - 2
     - 5 to 18
     - 128 of 14 banks
   * - IPv4 and IPv6 over 1,024 VRFs, IPv6
     - 7
     - 7 and 8
     - 736 of 4 banks, 304 of 5
   * - IPv6 pairs
     - 8 (skip nodes)
     - 8 to 12
     - 17 of 3 banks, 495 of 4

Notes on the profiles:

- Skip nodes and 2-unit lists change the one-VRF IPv4 table little, because its regions are dense. The 4,096-VRF table saves 35,100 units, and the early-bank table halves, because each of its level-2 regions holds four /24s in a 2-unit list.
- In the one-VRF BGP table the 327 moves are about one insert in 800, and the largest reads 117 nodes.
- The 4,096-VRF table fills 65 percent of node memory, mostly with leaves. Banks 0 to 3 hold standalone level-0 nodes and fill to 97 percent. Each level-0 list reserves 16 units in its bank, so its conversion finds a block before the stages of its children.
- In the host routes the level-0 and level-1 nodes are bitmap nodes, so the level-2 nodes open their level-3 lists two stages on, and the leaf arrays of the level-1 and level-2 nodes start five stages after their node. Every level-2 and level-3 group keeps a window of two banks or more, here and in the ten ``--list-heads`` replays of the five host tables.
- A new skip target above the last level goes to the earliest admitting bank from s+k, or from s+k+1 in IPv6 when its skip node sits under a bitmap node. In the customer and aggregate profiles the targets of the skip nodes above the dense level therefore sit right after their skip nodes, and every group of the dense level (the level-7 lists of the customer profile and the level-5 lists of the aggregate profile) keeps all five banks of its window. Under the replaced rows those targets took the last stages of their levels, and the dense level kept five banks in 24 of 256 groups and at most two banks respectively.
- An IPv4 target prefers the gap of its family per skipped level, so no group of the 4,096-VRF table that holds a skip node is left with its own bank only, and the table loads without a move.
- In the early-bank load three VRFs of six IPv6 /128 pairs and a small IPv4 table (10.0.0.0/8 with 10.1.2.0/24) go first. In the earlier formats each pair is a chain of 16 lists through banks 0 to 15. With skip nodes it is a skip node and a target, so the early banks stay nearly empty. The large table is 131,072 /24s, four in every /17 below 0.0.0.0/1. Its 67 moves read at most 159 nodes.
- In the mixed load, VRF v holds routes 128v to 128v+127 of ``bgp-ipv4-256k`` in load order and the 32 /64 routes of four customers of ``customers-ipv6`` (the routes 64v to 64v+31 of that profile in address order), all shuffled together.
- The IPv6 pairs load 2000::/3, 2001::/16, 2001:db8::/32 and 2001:db8::/48 first, then ::1/128 and ::2/128 of 2001:db8:0:2i::/64 for i from 0 to 32,767 in that order, as ``capacity_ipv6_pairs`` sends them. The targets of the level-2 and level-4 skip nodes above the pairs sit right after them (stages 3 and 5), so the level-7 nodes are in bank 7 and the level-8 skip nodes spread over banks 8 to 12. The level-7 nodes sit under a bitmap node, so their windows stop at bank 11, and the groups that the lower skip nodes of splits opened in bank 12 stay there. The 32,768 level-15 targets go to the latest admitting banks and fill banks 19 and 18 to 97 percent before the last 1,086 go to bank 17. Every level-8 group keeps a window of three banks or more.
- Under the replaced rows the targets above the pairs took the last stages of levels 3 and 5 (stages 6 and 9), the level-6 and level-7 nodes sat at their limits (stages 10 and 11) and every level-8 skip node landed in bank 12. Its level-15 targets all landed in bank 19, each exactly k stages after its skip node, so all 124 level-8 groups had a window of one bank, and bank 12 refused at route 15,858 the first copy that its full groups needed.

The model does not place two loads in full:

- ``capacity_second_vrf`` (a second copy of ``bgp-ipv4-16k`` after 10,000 churn commands in a first) needs deletes, which the model does not replay. The two tables take 35,130 units in the earlier formats, about 5 percent of node memory. Its three refusals under the rule replaced were conversions of full level-2 lists in a bank of split tails, with no move for a conversion. Under the new rule those groups have windows of at least seven banks and a conversion moves the parent's internal group.
- The variant of the mixed load with 32 scattered /64s per VRF is refused at route 128,793 of 163,840 with skip nodes (130,006 with 21 stages), and at 117,451 with 20 stages and 118,841 with 21 in the earlier formats, because the level-0 list groups of its IPv6 tables are pinned in bank 2. It is not one of the required loads.

Review cases
~~~~~~~~~~~~

The failing cases of the review of the first version of this rule (Design review) are replayed by the same model, ``make placement``, with the rule below, in both formats. The results are the same in both.

.. list-table:: Review cases, placement model (``make placement``)
   :header-rows: 1
   :widths: 10 60 30

   * - Finding
     - Load
     - Result
   * - F1
     - 64 IPv6 VRFs of 18 routes (2001::/16, 2002::/16 and sixteen /32s), then ``customers-ipv6`` to route 64,384, or ``aggregates-ipv6`` in full, in VRF 300
     - all placed
   * - F2
     - 3,640 such IPv6 VRFs, one after another
     - all 65,520 placed
   * - F3
     - 128 IPv4 VRFs of 17 /16s, the 4,096-VRF profile in VRFs 128 to 4,095, then a conversion in each of the 128
     - all placed, no conversion refused
   * - F4
     - 20,480 IPv6 hosts under 256 level-1 lists that convert after their groups opened
     - all placed
   * - F5
     - 12 IPv6 level-1 bitmap groups in bank 2, banks 1 and 3 to 19 pre-filled, then 7 IPv4 VRFs of 4,352 /16s and the rest of the IPv6 routes
     - all placed
   * - F6
     - A split that moves both groups of a level-1 bitmap node, when bank 5 holds the only 1,024-unit block outside the reserve and the internal group's first choice takes part of it
     - placed with one restart, both groups in bank 5. Under the replaced skip rows the level-1 node is the target of a level-0 skip node placed late, its groups start in banks 5 and 7, and the split is refused because no bank of the leaf group's window (5 to 19) takes its 248-unit copy.

Placement of nodes in stages
----------------------------

A node must sit in a later stage than its parent. A node at level L that can still get list or bitmap children is placed no later than the limit of its level, stage 16+L for IPv4 and L+4 for IPv6, so a legal stage always exists for every level that can still lie below it. Leaf arrays may sit in any stage after their node.

The RTL places by the rule of this section, except for the skip rows, which wait for skip nodes, and the leaf gap of 5 for an IPv6 node whose parent is a bitmap node with the windows that go with it and the cap of a leaf array's preferred stage at 19, which are specified and not built. The capacity loads of the README were measured with the rule it replaced, which placed a node's first list or bitmap array in the earliest bank of its range with 4,096 free units and moved at most one group per command.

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
   * - Leaf group of an IPv6 node N whose parent is a bitmap node
     - N's stage + 5 to 19, or N's stage + 1 to 19 when N's stage + 5 is past 19
   * - Internal group, holding nodes of level l
     - N's stage + 1 to the lower of limit(l) and the smallest child stage of the nodes in the group minus 1
   * - Internal group of an IPv6 node N whose parent is a bitmap node
     - as above, and no later than N's stage + 4

The smallest child stage counts the leaf and internal stages of every node in the group that has children of that kind. Once skip nodes exist, a skip node with k skipped levels and its target in stage t counts as a child in stage t-k+1, so a move never takes the stages that a later split of the skip needs.

A group whose window is one bank can only grow where it is. The rule keeps windows wide where the stage limits allow it, and keeps a bank from filling with arrays that cannot leave.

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
     - The units of every IPv6 list or bitmap array above the last level in the bank, plus 16 units for every level-0 list node in the bank, of either family. An array of level-15 nodes reserves nothing, because nothing is placed below it and its group's window runs to stage 19. Once skip nodes are built, an IPv6 skip target above the last level counts as an array of one element, a target at the last level counts nothing because nothing is placed below it, and a standalone level-0 skip node as a level-0 list node, because a split at its first level overwrites it with a list in place.
   * - Spare S
     - U - R, which can be negative

A block of n units that adds r units to the reservation is admitted by a bank when S >= n + r. So a bank keeps enough usable headroom for every IPv6 internal array above the last level in it to be copied once, and for every level-0 list in it to convert. IPv6 internal groups above the last level are the ones that reserve, because their windows are narrow. Every role that one block can take (a skip target, an element of a list array, the list array of a split node) carries the same figure, so a free always carries the reservation of its grant. IPv4 groups and all leaf groups reserve nothing, and their windows are wide.

Two kinds of request are covered by a reservation and are never admission-tested: the copy of an IPv6 list or bitmap array above the last level in its own bank, and the bitmap node of a level-0 conversion in the list's own bank. Every other request is admission-tested, including the copy of a leaf array or an IPv4 internal array in its own bank. When that copy is not admitted, its group moves to an admitting bank of its window, so wide groups leave a bank whose headroom is reserved instead of taking it.

Rules
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Block
     - Policy
     - Stages, preferred first
   * - IPv4 node's first list or bitmap array
     - ``PLACE_EARLY``
     - node stage + 4 to limit(child level), then from node stage + 1
   * - IPv6 node's first list or bitmap array
     - ``PLACE_EARLY``
     - node stage + 2 if the node's parent is a bitmap node, else node stage + 1, then the other of the two, each within limit(child level), then the internal window
   * - Target of a new IPv4 skip node above the last level (once skip nodes are built)
     - ``PLACE_EARLY``
     - the lower of s+4k and limit(L+k) to limit(L+k), then from s+k
   * - Target of a new IPv6 skip node above the last level (once skip nodes are built)
     - ``PLACE_EARLY``
     - s+k+1 if the skip node's parent is a bitmap node, else s+k, to limit(L+k), then from s+k
   * - Target of a new skip node at the last level (once skip nodes are built)
     - ``PLACE_LATE``
     - limit(L+k) down to s+k
   * - Skip target rebuilt in a new block (once skip nodes are built)
     - own bank, then as for a new target
     - the target's own stage, then as for a new target of its level, up to the lower of limit(L+k) and each child stage of the target minus 1
   * - Node N re-created at level L+j by a split of a skip node (once skip nodes are built)
     - ``PLACE_EARLY``
     - s+j to t-(k-j)
   * - Lower skip node S2 of that split (once skip nodes are built)
     - ``PLACE_ROOM``
     - N's stage + 1 to t-(k-j-1)
   * - A node's first leaf array
     - ``PLACE_EMPTY``
     - the lower of node stage + g and 19 to 19, then from node stage + 1
   * - Standalone level-0 node
     - ``PLACE_EARLY``
     - 0 to limit(0)
   * - Bitmap node of a level-0 conversion
     - own bank, then ``PLACE_EARLY``
     - the list's own stage, then 0 to the lower of limit(0) and each child stage of the node minus 1
   * - Standalone leaf under a root pointer
     - ``PLACE_EMPTY``
     - 0 to 19
   * - Copy of an array of a group that holds elements
     - exact
     - the group's stage, admission-tested unless covered
   * - Group that moves
     - ``PLACE_ROOM``
     - the group's window without its own stage

The gap g of leaf arrays is 4 for IPv4 and 2 for IPv6, except that an IPv6 node whose parent is a bitmap node has a gap of 5. The policies are:

- ``PLACE_EARLY`` takes the earliest admitting bank from the preferred stage, then the earliest admitting bank from the low stage.
- ``PLACE_EMPTY`` takes the admitting bank with the most free units from the preferred stage, then from the low stage.
- ``PLACE_ROOM`` takes the admitting bank with the largest spare.
- ``PLACE_LATE`` takes the latest admitting bank of its range. It is needed only once skip nodes are built, and the allocator does not offer it yet.
- When no bank admits, all four take the bank with the largest spare that can hold the block.
- Ties go to the lower stage.

The IPv6 first list or bitmap array has two candidate stages only, and the fallback to the largest spare over the group's window is the one place that can spend more than one spare stage.

IPv4 has 16 stages to spare on a path of four levels. A gap of 4 at levels 0 to 2 puts a level-3 group no later than stage 12 for a level-0 node in stage 0, well within the limit, and gives every IPv4 group a window of several banks. Leaf arrays keep the gap as well, because a leaf array right after its node would cap the window of the group that holds the node at that node's own stage, and at level 0 it would leave a conversion only the stages before it. The banks a gap skips take the level-0 nodes and leaves of other tables, IPv6 nodes, and the groups that move into them.

IPv6 has only four spare stages on a path of sixteen levels, and a fixed gap per level fails one profile or another. Spent on levels 1 to 6 it pins levels 7 to 14 to one bank each, and spent nowhere it leaves the level-2 groups of 64K random /128s with one bank. We spend one where a group will be large. A node whose parent is a bitmap node sits in a group of up to 256 nodes, and that group keeps at least two banks only if the node's own children start two stages on. IPv6 leaf arrays start two stages on for the same reason, and they cost no stage on the path because nothing is placed below a leaf.

The internal group of such a node opens at node stage + 2 and moves within node stage + 1 to node stage + 4. The cap is needed because the members of that group are themselves IPv6 nodes under a bitmap node. Their leaf arrays start five stages after the group, so the smallest child stage alone would let the window reach node stage + 5 or later. The node's own leaf arrays start at node stage + 5 and their group moves within node stage + 5 to 19, so the two windows of the node never share a bank. Leaf arrays of many sizes that shrink as their leaves split into lists would otherwise cut the window's banks into blocks of order 2 to 7, while a quarter array of more than 32 lists needs a block of order 8. Usable headroom and spare count order-6 blocks and units, not blocks of order 8, so they stay large in that state. In ``hosts-ipv6`` the level-1 groups then have no bank in their window with four order-8 blocks, and an insert answers no-memory at about route 30,000 with banks 5 to 19 mostly free.

The gap is fixed when a node's first leaf array is placed. Leaf arrays placed while the parent was still a list keep their stage until their group moves, and the move then uses the window of a node under a bitmap node. A node in stage 15 or later has no stage + 5, so its leaf arrays prefer stage 19 and its leaf group moves within node stage + 1 to 19. The lower skip node S2 of a split and the old target of a split at j = k-1 open N's internal group by their own rows and can lie past N's stage + 4. Such a group grows in its bank and moves only within its window.

The rows marked for skip nodes apply once they are built. In those rows s, k and L are the stage, count and level of the skip node that holds the target or that is split, and t is the stage of its target. The chain of a split of a leaf is then a skip node and its target. The skip node goes where the top of today's chain goes (into the node's list array, or as a standalone level-0 node), and the target by its own row. A skip node counts as a child in stage t-k+1 wherever a range is bounded by child stages. The placement model replays these rows for inserts (Capacity profiles).

An IPv6 skip target above the last level is placed like the node N of a split, as early as its bank admits it from s+k, or from s+k+1 when the skip node's parent is a bitmap node. A split of the skip node at its first level leaves a list node N in its place with the target as N's list array, and N then holds a group whose window ends before the target's own children. The extra stage keeps that window two banks wide, as the first list or bitmap array of a node under a bitmap node is placed two stages on. Its own subtree then keeps the most stages below it, and the groups under it keep their windows. The extra stage under a bitmap node comes out of that subtree, as it does for the first array of a node under a bitmap node. The group that holds the skip node loses the banks from t-k+1 on. IPv4 has stages to spare, and a target at s+k would cap the window of the group that holds the skip node at that node's own stage, as a leaf array right after its node would. An IPv4 target therefore prefers the gap of its family per skipped level, s+4k, capped at limit(L+k). A target at the last level goes as late as admission allows, from limit(L+k) down to s+k, so the group that holds the skip node keeps its whole window, and it reserves nothing because nothing is placed below it. S2 of a split goes to the bank with the largest spare between N's stage + 1 and t-(k-j-1), which spreads the skip nodes of many splits over the banks they may use.

The rows these replace (``--late-targets`` in the placement model) put every new target in the last two stages of its level with ``PLACE_EMPTY`` and S2 with ``PLACE_EARLY``. In the IPv6 pair profile the targets above the pairs then took the last stages of levels 3 and 5, every level-8 skip node landed in bank 12 with a window of one bank, and the load was refused at route 15,858 of 65,536 (Capacity profiles).

A target at the last level that widens or converts is rebuilt in a new block, in its own bank when the block fits there and otherwise in the latest bank of its range that admits it. Because it reserves nothing, its own bank can be full at that moment. The insert answers no-memory only when no bank from s+k to limit(L+k) can hold the block (update engine section, Targets in new blocks). That range can be full while other banks are empty. When every IPv6 pair of ``capacity_ipv6_pairs`` is given a fifth host after the load, the placement model refuses 12,748 of the 32,768 widened targets, with banks 18 and 19 full and banks 13 to 16 empty (``make placement``, case ``pairs_widen``). The fix is a move of the group that holds the skip node, led by the new target block, with ``PLACE_ROOM`` over that group's window limited to the banks s' for which some bank from s'+k to limit(L+k) can hold the block. It is specified here and not built.

Moves
~~~~~

A copied array asks for its group's stage exactly. When that bank refuses it, the group moves with ``PLACE_ROOM`` to another bank of its window, and every other array of the group follows with its own edit. One command may move both groups of one node, and a restart gives back every block of the command and places the refused group first (update engine section, Moving a copied array). A non-covered copy that no other bank of its window can take is made in its own bank when it fits there. No-memory is answered only when no bank of some array's window can take it.

Stage count
~~~~~~~~~~~

We keep 20 stages and the latency of 46 cycles. With 20 stages the placement model places in full every required profile that it replays, in both formats (the IPv6 pairs with skip nodes only), and a 21st stage places no further load. The variant of the mixed load with 32 scattered /64s per VRF, which is not required, does not fit with a 21st stage either. A 21st stage would therefore cost two cycles of latency for no profile.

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

An ``alloc_req_t`` asks for ``size`` units in one bank of the range ``stage_lo`` to ``stage_hi``, or for ``size`` entries in the result memory. ``stage_pref`` is the preferred low stage, ``stage_mask`` leaves out the banks that a moving group has already tried, ``resv`` gives the units that the block adds to its bank's reservation, and ``covered`` marks a request that the admission test leaves out. The answer's ``admitted`` bit says whether the bank chosen admitted the request. The allocator chooses the bank by the policy, takes the smallest power-of-two block that holds the request and answers with one ``alloc_rsp_t``, in request order. The unused tail goes back to the free lists in the background. ``ok`` is clear only when no bank in the range has a large enough block after every tail and free that the allocator has taken for those memories has reached its lists, so a refusal does not depend on timing. Frees still held in the reclamation queue are not counted, which is why the engine waits for the allocator to go idle before its one retry. Result memory requests are rounded up to pairs. ``from_reserve`` is set in an answer whose block could be granted only because the request had ``reserve_ok`` set, and the engine then puts the array back so that the reserve is whole again before its next command.

A ``free_req_t`` returns a range that was allocated earlier, or a slice of one, with the reservation units it held (``resv``), which the allocator splits into aligned power-of-two blocks and merges with free buddies. A deferred free is held in the reclamation queue for at least the pipeline latency after it was queued, so the engine queues a block only once the commit that unlinked it has been performed. A free that is not deferred, for blocks that were never published, goes straight back. A full queue holds off ``free_req`` and never drops a block.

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
