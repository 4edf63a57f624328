Lookup pipeline
===============

The lookup pipeline (``pys_lpm_lookup_pipe``) takes one lookup in every cycle and returns its result exactly 46 cycles later. It registers the request, reads the root entry of the lookup's table, walks the trie through 20 identical walk stages and finishes with one read of the result memory. Every lookup passes every stage, so the latency never depends on the key or the table. A stage reads its bank only when the lookup's next node sits in that stage, and every other stage passes the lookup through. The memories are outside the pipeline, which drives their lookup read ports and gets the data back in the following cycle.

.. list-table:: Units
   :header-rows: 1

   * - Module
     - Cycles
     - Work
   * - ``pys_lpm_intake``
     - 3
     - Request register, root table read, root pointer select
   * - ``pys_lpm_walk_stage`` (20 instances, parameter ``Stage``)
     - 2 each
     - Read cycle and decode cycle of one trie level
   * - ``pys_lpm_result_stage``
     - 3
     - Best-match finish, result memory read, result register
   * - ``pys_lpm_lookup_pipe``
     - none
     - Assembly and pipeline-wide assertions

The state types and the rank function live in ``pys_lpm_walk_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 30 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - Clock and asynchronous active-low reset
   * - ``lkp_valid_i``
     - in
     - 1
     - A lookup is presented in this cycle
   * - ``lkp_req_i``
     - in
     - ``lkp_req_t``
     - Family, VRF, address and tag
   * - ``res_valid_o``
     - out
     - 1
     - High 46 cycles after ``lkp_valid_i``
   * - ``res_o``
     - out
     - ``lkp_rsp_t``
     - Tag, next hop, matched length and status, zero while ``res_valid_o`` is low
   * - ``root_rd_valid_o``
     - out
     - 1
     - Root table read
   * - ``root_rd_index_o``
     - out
     - 13
     - {family, VRF}
   * - ``root_rd_data_i``
     - in
     - 65
     - ``root_entry_t`` of the read, one cycle later, zero for an invalid entry
   * - ``bank_rd_valid_o``
     - out
     - 20
     - Bit s reads the bank of stage s
   * - ``bank_rd_row_o``
     - out
     - 20 x 11
     - Row of each bank read
   * - ``bank_rd_data_i``
     - in
     - 20 x 1024
     - Row of each bank read, one cycle later
   * - ``result_rd_valid_o``
     - out
     - 1
     - Result memory read
   * - ``result_rd_index_o``
     - out
     - 19
     - Result entry index
   * - ``result_rd_data_i``
     - in
     - 20
     - Next hop of the read, one cycle later

Every read valid is the output of a flop. The decision that a memory is read in cycle c is taken in cycle c-1 and registered, so each memory knows at the start of a cycle whether its update port may be granted. A lookup never asserts a read valid that it does not need:

- every lookup reads the root table once;
- a stage reads its bank only when the lookup's next pointer has that stage and a code other than none;
- the result memory is read only when the best match is a prefix of a list or bitmap node. A best match from a leaf, the /0 route or no match at all reads nothing.

Timing
------

The table gives the cycle in which each step happens for a lookup presented in cycle t. Walk stage s takes cycles t+3+2s and t+4+2s.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Cycle
     - Unit
     - Work
   * - t
     - Intake
     - Request sampled. For IPv4, address bits [95:0] are replaced by zero.
   * - t+1
     - Root read
     - ``root_rd_valid_o`` with index {family, VRF}
   * - t+2
     - Root select
     - Root entry arrives. The root pointer is picked by key bit 0, the best match starts from the /0 route, and the read flag of stage 0 is registered.
   * - t+3+2s
     - Stage s, read
     - ``bank_rd_valid_o[s]`` and the row when the next stage is s. The key byte of the next level and the child index mask are registered. The rank left by the previous stage is added to the best match.
   * - t+4+2s
     - Stage s, decode
     - The row arrives from the bank's output register. The node is decoded and the next pointer, level, best match, pending rank and the read flag of stage s+1 are registered.
   * - t+43
     - Finish
     - The rank left by stage 19 is added, and the result read is decided.
   * - t+44
     - Result read
     - ``result_rd_valid_o`` and ``result_rd_index_o``
   * - t+45
     - Output
     - The next hop arrives and the response is formed.
   * - t+46
     - Output
     - ``res_valid_o`` and ``res_o``

.. list-table:: Latency budget
   :header-rows: 1

   * - Step
     - Cycles
   * - Intake
     - 1
   * - Root read and select
     - 2
   * - Walk stages 0 to 19
     - 40
   * - Best-match finish
     - 1
   * - Result read
     - 1
   * - Output register
     - 1
   * - Total
     - 46

Lookup state
------------

The ``next_small`` field below belongs to 2-unit lists, which are specified and not built yet.

Between stages a lookup is carried as the fields below. The valid flag, the read flag of the next stage and the pending flag are reset. The wide fields are not, because every use of them is qualified by a reset flag.

.. list-table:: Walk state (``walk_state_t`` and ``pending_t``)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - valid
     - 1
     - The slot holds a lookup
   * - read
     - 1
     - The stage that receives the lookup reads its bank
   * - family, tag
     - 1, 16
     - From the request
   * - key
     - 128
     - Address, with bits [95:0] zero for IPv4
   * - next
     - 22
     - ``node_ptr_t`` of the next node. Code none means the walk has ended.
   * - next_small
     - 1
     - The next node is a 2-unit list. Set from the size flag of the array that holds it, from ``target_small`` of a skip node, and clear under a root pointer.
   * - level
     - 4
     - Trie level of the next node
   * - best.kind
     - 2
     - None, default (/0 route), inline (leaf next hop) or result (result memory entry)
   * - best.len
     - 8
     - Length of the best match
   * - best.value
     - 20
     - Next hop for default and inline, result index for result
   * - pending flag
     - 1
     - The previous stage matched a node prefix whose rank is still to be added
   * - pending.base
     - 19
     - Result base of that node
   * - pending.below
     - 254
     - One bit per prefix of that node that lies below the match

Walk stage
----------

Skip nodes and 2-unit lists are specified in this section and not built yet. The walk stage decodes neither, and its figures below are those of the current design.

Read cycle
~~~~~~~~~~

The stage presents ``next.addr[14:4]`` as the row and drives its read valid from the incoming read flag. In the same cycle it extracts the key byte of the next level (``key_byte(key, level)``) and builds the child index mask, whose bit j is set when j is below the low six bits of the key byte. It also builds the skip level mask, whose bit j (0 to 14) is set when j is at least the level. All three are registered, so the decode cycle starts from registered node data, a registered key byte and ready masks.

When the pending flag is set, the stage adds the rank to the best match: ``best.value = pending.base + popcount(pending.below)``. This keeps the 254-bit popcount out of the decode cycle, one stage after the match was found.

Decode cycle
~~~~~~~~~~~~

The node sits in the row at column ``next.addr[3:0]``. A bitmap node is the whole row, an IPv6 leaf is the 256-bit quarter of the row at column ``addr[3:2]`` times 4, and an IPv4 leaf is the 64-bit unit at the column. A list node or skip node is read as 256 bits: the low 128 bits are the half row at column ``addr[3:1]`` times 2, and the high 128 bits are zero when ``next_small`` is set and otherwise the half above it. For a 4-unit element, which starts on a column that is a multiple of 4, this is its own quarter. For a 2-unit list it is the list with entries 4 to 15 empty and the skip flag clear. A stage whose read flag was clear passes the state on unchanged, apart from the rank added in the read cycle.

A leaf compares the first ``len`` bits of its prefix with the key (32 bits for IPv4, 128 for IPv6), with the mask built directly from the length. On a match the best match becomes the leaf's inline next hop with the leaf's length. Either way the next code becomes none and the walk ends.

A skip node (code list and the skip flag set) at level L with count k compares the stored key bytes with key bits [126:7], byte by byte. Byte j takes part when j is at least L, from the skip level mask, and j is below L+k, from a 4-bit add of the level and the count. The compare holds when every byte that takes part is equal. On a match the next pointer becomes the target pointer, ``next_small`` becomes ``target_small`` and the level becomes L+k. On a mismatch the next code becomes none and the walk ends. The best match is left as it was in both cases, because a skip node holds no prefix and sets no pending rank.

A list or bitmap node at level L first looks for prefixes. For each relative length r from 0 to 7 the candidate position is ``prefix_pos(key byte, r)``. A bitmap node reads ``int_bitmap`` at each candidate, and a list node compares each of its prefix entries with each candidate. The match is the largest r found, its length is 8L+1+r and its position is p. On a match the best match becomes a result entry of that length, and the stage registers the pending rank:

- bitmap node: bits 1 to p-1 of ``int_bitmap``;
- list node: one bit per prefix entry (non-zero value, ``is_child`` clear) whose position is below p.

The node then looks up the child at index i, the key byte. For a list node the entries, bases and flags are the same fields for both sizes, since a 2-unit list reads as a list node with entries 4 to 15 empty.

- A bitmap node selects quarter q = i[7:6] and reads the code c of index i. For each of the three codes it counts the indices of the quarter below i[5:0] that have that code (at most 63 two-bit compares each), and the count for c is the rank. The bases are those of quarter q.
- A list node finds the child entry whose index equals i, which gives c. For each code it counts the child entries of that code with an index below i (at most 16), and the count for c is the rank.

Counting all three codes at once lets the popcounts run beside the code select instead of after it. The next pointer is then formed as below, ``next_small`` takes the list size flag of the node (``list_small``, or ``list_small[q]`` of a bitmap node), and the level increases by one. When c is none the walk ends.

.. list-table:: Next pointer
   :header-rows: 1

   * - Child code
     - Stage
     - Unit address
   * - Leaf
     - leaf stage
     - leaf base + rank (IPv4), leaf base + 4 x rank (IPv6)
   * - List
     - internal stage
     - 2 x list base + 2 x rank when the array holds 2-unit lists, else 2 x list base + 4 x rank
   * - Bitmap
     - internal stage
     - 16 x (bitmap base + rank)

The read flag for the following stage is set when the next code is not none and the next stage equals ``Stage`` + 1. It depends on the child code and the two stage fields only, not on the address add. For a skip node it is the compare result and the target stage.

The decode cycle holds the quarter select of the codes, the masked code compares, a 63-bit popcount, the selection by child code and an add of at most 15 bits. This is the path that must meet 2.5 ns. We synthesized one stage alone with the stock flow at the slow corner, with ideal wires and 500 ps of input delay on every input. The decode path from the bank data then arrives at 1.80 ns, and the worst path of the stage is the rank add of the read cycle at 1.85 ns. Placement and routing have not been run.

Skip nodes and 2-unit lists add to the decode cycle as estimated below. The estimate is for the slow corner, where a 32-bit add stage takes about 1.1 ns, and we take one gate level as about 35 ps. The estimate is to be replaced by the unit's synthesis (``make -C syn synth DESIGN_NAME=pys_lpm_walk_stage``) once the stage is built.

- The skip compare runs beside the list decode and off the critical path. From the half-row select, it takes one XOR level, two levels to merge each byte and two or three levels to merge the 15 bytes, about 0.2 ns. Its mask waits for a 4-bit add of level and count and a 4-bit compare per byte, about 0.25 ns. The compare result is ready about 0.5 ns after the node data, when the popcount path still has about 0.8 ns to go.
- The level mask of the read cycle is 15 compares of a 4-bit level with constants, beside the key byte extract.
- The list rank is doubled for a 4-unit array before the base add, one 2:1 mux level on the critical path (about 0.04 ns). The size flag comes from a field of the node and is ready long before the rank.
- The next pointer takes one more mux level for the skip target (about 0.04 ns). The skip flag and the compare result are ready long before the child address.
- The half-row select of a list adds one mux level on the list path, which runs beside the longer bitmap popcount path.

The decode path therefore grows by about 0.1 ns, to about 1.9 ns of the 2.5 ns, and the read-cycle rank add at 1.85 ns does not change. The stage keeps its two cycles, so the latency stays 46 cycles with 20 stages. A skip node uses the read and decode cycles of its own stage like any node, and its target lies at least k stages later, so a walk never needs more stages than it has.

Best match
----------

The skip node in the rule below is specified and not built yet.

Every node on a walk lies at least one level below the previous one (a skip node's target lies k levels below it), so every match found later is longer than the one held. The rule is therefore that a match found later always replaces the one held, without a length compare. The root select starts the best match as the /0 route when the root entry holds one, and as none otherwise.

The finish cycle adds the last pending rank. The result stage then reads the result memory for a best match of kind result and forms the response.

.. list-table:: Response
   :header-rows: 1

   * - Best match
     - Status
     - Next hop
     - Length
   * - None
     - miss
     - 0
     - 0
   * - Default
     - default
     - next hop of the /0 route
     - 0
   * - Inline
     - hit
     - leaf next hop
     - leaf length
   * - Result
     - hit
     - result memory entry
     - 8L+1+r

Reset
-----

Reset clears the valid, read and pending flags of every slot and the response register. Lookups in flight are dropped, no read valid is asserted while ``rst_ni`` is low, and a lookup presented in the first cycle after reset is handled normally.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Checks
   * - ``latency_a``
     - pipe
     - ``res_valid_o`` equals ``lkp_valid_i`` of 46 cycles earlier, with lookups before reset excluded
   * - ``no_read_past_walk_a``
     - pipe
     - No lookup leaves the walk with a read pending
   * - ``read_own_stage_a``
     - stage
     - A bank read belongs to a valid lookup whose next stage is this stage, so a lookup reads a bank at most once
   * - ``child_stage_later_a``
     - stage
     - A child lies in a later stage that exists
   * - ``child_level_a``
     - stage
     - A node at the last level of its family has no children
   * - ``bitmap_aligned_a``, ``quad_aligned_a``
     - stage
     - Node addresses are aligned to the node size
   * - ``leaf4_length_a``, ``leaf6_length_a``
     - stage
     - Leaf lengths are in range
   * - ``list_index_unique_a``
     - stage
     - At most one list child entry matches the index
   * - ``walk_ended_a``
     - result
     - Every walk has ended by the finish cycle
   * - ``*_known_a``
     - all
     - Read valids, the result valid and the response are never unknown

Skip nodes and 2-unit lists add the assertions below, which are specified and not built yet.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Module
     - Checks
   * - ``skip_count_a``
     - stage
     - A skip node has a count of 1 to 15 and the level plus the count is at most the last level of the family
   * - ``skip_target_a``
     - stage
     - The target of a skip node at level L in stage ``Stage`` has code list or bitmap and a stage from ``Stage`` + k to the limit of level L+k (16+L+k for IPv4, L+k+4 for IPv6), and a 2-unit target has code list
   * - ``skip_bytes_a``
     - stage
     - The stored key bytes outside the skipped levels are zero
   * - ``small_spare_a``
     - stage
     - Bits [127:114] of a 2-unit list are zero, so its entries lie in slots 0 to 3
   * - ``small_aligned_a``
     - stage
     - A 2-unit list starts on an even column

The table assertions (child stage, level, alignment, leaf length, unique index, and those above) hold for every table that the update engine builds, so a failure at the top level points to the engine.

Unit testbench
--------------

The unit testbench (``dv/unit/lookup``) drives ``pys_lpm_lookup_pipe`` from C++ with models of the root table, the 20 banks and the result memory that answer a read in the next cycle and drive noise when nothing was read. A table builder written from the node formats encodes random route sets into these memories. The tables cover:

- both families and several VRFs, including the same VRF number in both families, an empty table and a table with only the /0 route;
- list and bitmap nodes (small bitmaps included), IPv4 and IPv6 leaves, and children placed in random later stages or in the very next one;
- /32 and /128 hosts, lengths one short of a stride boundary and one past it, and a lone host that becomes a leaf under a root pointer;
- full quarters of 64 children, so child ranks reach 63;
- a ladder of every length of one address in each family, so that every relative length of every level is matched.

Skip nodes and 2-unit lists are specified and not built yet. Once they are, the builder also encodes the canonical trie with them, and the tables add:

- skip nodes of every count from 1 to 15 in IPv6 and 1 to 3 in IPv4, under root pointers and in list arrays of list and bitmap nodes, with targets of both list sizes and bitmap targets, in the next legal stage and in later ones;
- keys that differ from a skip node in each skipped byte, in the first and the last bit of a byte, and keys that match every skipped bit but the last;
- 2-unit lists at both halves of a quarter, in list arrays of list nodes and in quarters of bitmap nodes, beside 4-unit arrays in the other quarters;
- coverage bins for a skip match and a mismatch at every count, a 2-unit list at each half of a quarter and a 2-unit skip target.

The table of the Step-by-Step Example in "Understanding Routing Table Lookup Algorithm: Network Algorithm" (0.0.0.0/0, 192.168.0.0/16, 192.168.1.0/24, 192.168.1.128/25) is looked up first, with 192.168.1.200, 192.168.1.10 and 8.8.8.8, which must return the /25, the /24 and the default route.

Expected results come from a brute-force LPM over the route list. The testbench checks:

- every response, its tag and its latency of exactly 46 cycles, with lookups back to back and in bursts, and a zero response while ``res_valid_o`` is low;
- the cycle, index and row of every root, bank and result read, against a walk of the builder's own node tree, and that nothing else is read;
- a reset in mid-traffic, with a lookup in the first cycle after it and after the first reset;
- coverage bins for node kinds, matched relative lengths at every level of both families, child codes under both node kinds, a child rank of 63 and a read in every stage. A bin that is not hit fails the run.

It is built with ``--assert``, ``--x-assign unique`` and ``--x-initial unique`` and run with ``+verilator+rand+reset+2``. ``make -C dv/unit/lookup BUILD=<dir> run`` runs seeds 1 to 3 with 40,000 lookups each, and all three pass. Seeds 1 to 20 were also run once and passed.
