Memories, update bus and array copier
=====================================

Every node bank, the root table and the result memory is a set of single-port RAMs behind one wrapper with a lookup port and an update port. The lookup port always wins. The update engine, the array copier and the allocator reach the update ports through one arbiter per memory, and the copier moves whole arrays a row at a time. All RAMs are instances of ``pys_lpm_ram_sp``, which returns read data in the cycle after the read and holds it only for that cycle.

Memory wrappers
---------------

Each wrapper takes its lookup read enable straight from a pipeline register, so the update side knows early in the cycle whether it has the RAM. The update port is ready in exactly the cycles in which the lookup read enable is low. An update write taken in a cycle writes all of its enabled columns or lanes in that cycle, and an update read reads the whole row. The read data output carries the row read in the previous cycle, by whichever port read it.

Node bank
~~~~~~~~~

``pys_lpm_node_bank`` holds one stage's 2,048 rows of 16 units. Each unit column is its own 2,048 x 64 RAM (``g_col[c].u_ram``), so a write enables only the columns in its mask and leaves the other units of the row untouched. A lookup read enables every column.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lk_valid_i``
     - in
     - 1
     - Lookup read in this cycle, from a pipeline register
   * - ``lk_row_i``
     - in
     - 11
     - Row to read
   * - ``up_valid_i``
     - in
     - 1
     - Update access offered
   * - ``up_ready_o``
     - out
     - 1
     - ``!lk_valid_i``
   * - ``up_write_i``
     - in
     - 1
     - Write when set, read when clear
   * - ``up_row_i``
     - in
     - 11
     - Row of the access
   * - ``up_mask_i``
     - in
     - 16
     - Column enables of a write, ignored by a read
   * - ``up_wdata_i``
     - in
     - 1,024
     - Unit c in bits [64c+63:64c]
   * - ``rdata_o``
     - out
     - 1,024
     - Row read in the previous cycle

A write with an empty mask must never be offered.

Root table
~~~~~~~~~~

``pys_lpm_root_table`` keeps 8,192 entries of ``root_entry_t`` (65 bits) in one RAM (``u_ram``) and one valid flop per entry. Reset clears the flops and leaves the RAM alone. An update write stores the entry and sets its flop. A read registers the flop of the entry it reads, and ``rdata_o`` is all zero when that flop was clear, so a table that has never been written reads as empty. No access clears a flop, and the engine empties a table by writing a zero entry.

The ports follow the node bank, with ``lk_index_i`` and ``up_index_i`` (13 bits) in place of the rows, ``up_wdata_i`` of 65 bits and no mask.

With ``PYS_LPM_BACKDOOR`` defined the module also exports ``pys_lpm_root_valid_peek(index, valid)`` for the testbench and registers its scope as kind ``root_table``.

Result memory
~~~~~~~~~~~~~

``pys_lpm_result_mem`` holds 393,216 next hops of 20 bits in eight lanes of 49,152 x 20 (``g_lane[k].u_ram``). Entry i sits in row i[18:3] of lane i[2:0]. A lookup enables only the lane of its entry and returns the 20-bit next hop on ``lk_rdata_o`` in the next cycle. The update port works on whole rows.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lk_valid_i``
     - in
     - 1
     - Lookup read in this cycle
   * - ``lk_index_i``
     - in
     - 19
     - Entry index, below 393,216
   * - ``lk_rdata_o``
     - out
     - 20
     - Entry read in the previous cycle
   * - ``up_valid_i``, ``up_ready_o``, ``up_write_i``
     - in, out, in
     - 1
     - As for the node bank
   * - ``up_row_i``
     - in
     - 16
     - Row of the access
   * - ``up_mask_i``
     - in
     - 8
     - Lane enables of a write
   * - ``up_wdata_i``
     - in
     - 160
     - Lane k in bits [20k+19:20k]
   * - ``up_rdata_o``
     - out
     - 160
     - All lanes of the row read in the previous cycle

Update access paths
-------------------

Each memory has its own update path. ``pys_lpm_upd_arb`` holds one arbiter per memory (20 banks, the result memory and the root table), so accesses to different memories are taken in the same cycle and a request to a memory that the lookups are using never holds up a request to another one. The update engine and the array copier each have one request port that can reach any memory. The allocator has one port per bank and one for the result memory, each used only by the sequencer of that memory.

.. list-table::
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``eng_req_valid_i``, ``eng_req_ready_o``, ``eng_req_i``
     - in, out, in
     - 1, 1, ``upd_req_t``
     - Request of the update engine, held until taken
   * - ``eng_rsp_valid_o``, ``eng_rsp_o``
     - out
     - 1, ``upd_rsp_t``
     - Answer to the update engine
   * - ``copy_req_valid_i``, ``copy_req_ready_o``, ``copy_req_i``
     - in, out, in
     - 1, 1, ``upd_req_t``
     - Request of the array copier, held until taken
   * - ``copy_rsp_valid_o``, ``copy_rsp_o``
     - out
     - 1, ``upd_rsp_t``
     - Answer to the array copier
   * - ``alloc_req_valid_i[m]``, ``alloc_req_ready_o[m]``, ``alloc_req_i[m]``
     - in, out, in
     - 21 each
     - Request of the allocator sequencer of memory m, held until taken
   * - ``alloc_rsp_valid_o[m]``, ``alloc_rsp_o[m]``
     - out
     - 21 each
     - Answer to the allocator sequencer of memory m
   * - ``mem_up_valid_o[t]``, ``mem_up_ready_i[t]``, ``mem_up_o[t]``
     - out, in, out
     - 22 each
     - Update port of memory t, with its own copy of the request fields
   * - ``mem_rsp_valid_i[t]``, ``mem_rsp_tag_i[t]``, ``mem_rsp_write_i[t]``, ``mem_rdata_i[t]``
     - in
     - 22 each
     - Answer of memory t, with the source tag and write flag of its request and the row read, zero above the memory's width

Memory t is bank t for t below 20, the result memory for t = 20 and the root table for t = 21. The allocator port of memory m serves memory t = m.

The memory wrappers keep this update port contract, which replaces the earlier one in which a request was performed in the cycle it was taken:

- A request taken in cycle t is held in the wrapper's update register and performed in the first cycle from t+1 on in which the lookup side does not use that memory. All of its columns or lanes are written in that one cycle. Requests to one memory are performed in the order taken.
- The answer (valid, source tag, write flag and read data) comes in the cycle after the request was performed. For a write it means the write has been performed.
- Ready is high when the update register is empty or is being performed in this cycle. It depends only on registered state and the lookup read enable, which comes from a pipeline register.

In every cycle each arbiter picks one request among those aimed at its memory, in round-robin order over the engine, the copier and the allocator, and offers it to the wrapper only when the wrapper is ready, so an offer is always taken. A source that stays waiting is taken within three of the memory's ready cycles. The engine and the copier may each have requests outstanding at one memory at a time: a request of theirs to another memory waits until every answer to their earlier requests has arrived. Every answer to the engine or the copier therefore comes from one memory, in the order of the requests, at most one per cycle. Answers are routed by their source tag, and an allocator answer from memory m goes to allocator port m.

For a read, ``rdata`` holds the bank row, the root entry in bits [64:0] or the eight result lanes in bits [159:0], zero above. No request is taken in reset or in the first cycle after it.

Array copier
------------

``pys_lpm_copy`` takes one ``copy_req_t`` at a time on a valid and ready handshake, runs it over the bus as source ``UpdSrcCopy`` and pulses ``done_o`` for one cycle when the answer to its last write arrives. That pulse is the engine's write fence. ``copy_ready_o`` is low while a copy is in flight, in reset and in the first cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``copy_valid_i``, ``copy_ready_o``
     - in, out
     - 1
     - Copy request handshake
   * - ``copy_i``
     - in
     - ``copy_req_t``
     - The copy
   * - ``done_o``
     - out
     - 1
     - Every write of the copy has been performed
   * - ``req_valid_o``, ``req_ready_i``, ``req_o``
     - out, in, out
     - 1, 1, ``upd_req_t``
     - Bus request as source 1
   * - ``rsp_valid_i``, ``rsp_i``
     - in
     - 1, ``upd_rsp_t``
     - Bus answer

Request
~~~~~~~

In a node bank a copy moves ``count`` elements of ``elem_size`` units (1, 4 or 16) from unit address ``src_addr`` to ``dst_addr`` in bank ``stage``. For ``mem`` set to ``MEM_RESULT`` the addresses are entry indices and an element is one entry, whatever ``elem_size`` holds. The destination receives:

- ``EDIT_NONE``: the ``count`` source elements;
- ``EDIT_INSERT``: source elements 0 to ``edit_index``-1, then the new element, then the rest of the source, ``count`` + 1 elements in all. The new element is ``insert_data`` with unit k in bits [64k+63:64k], or ``insert_data[19:0]`` for a result entry;
- ``EDIT_REMOVE``: the source without element ``edit_index``, ``count`` - 1 elements in all.

The requester must keep these rules, and the copier asserts them:

- ``edit_index`` is at most ``count`` for an insert and below ``count`` for a remove;
- ``dst_addr`` is a multiple of the element size, and so is ``src_addr`` for the row counts below to hold;
- the source and destination ranges do not overlap, although they may share rows.

``count`` may be 0. An insert into an empty array writes just the new element. A copy whose destination is empty (no edit with ``count`` 0, or a remove from a one-element array) makes no access and pulses ``done_o`` in the cycle after it was taken.

Operation
~~~~~~~~~

We see the destination as one run of units fed by a stream of pieces. The head of the source (before the edit point), the new element and the tail of the source (after the edit point, less the removed element) follow each other in the stream. A piece is the part of one source row that belongs to the head or the tail, or the new element, so it is never longer than a row. Rows are 16 units in a bank and 8 entries in the result memory.

- Each read piece costs one bus read of its source row, and the new element costs none.
- The answer is captured one cycle after the read is taken, and the piece is rotated into a ring of 48 slots in the next cycle.
- The ring is filled from the column of ``dst_addr`` onwards, so a full ring row is exactly one destination row. The first row's slots below that column are never written to the RAM.
- A full ring row is written with a mask that enables only the units inside the destination range, which protects neighbouring arrays that share the first and last rows.
- The part-filled last row is written once the source is exhausted.

A piece is issued only when the ring has room for it after every piece already in flight, which bounds the ring to 48 slots. Writes have priority over reads on the copier's own request, except that a read already offered stays offered until it is taken, as the bus requires.

A row that holds both the end of the head and the start of the tail is read twice, so an edit in the middle of a row costs one extra read. Removing a whole 16-unit element never reads its row.

Cost
~~~~

Without lookup load a copy of n units costs about ``2 * ceil(n / 16)`` bus accesses in a bank, or ``2 * ceil(n / 8)`` in the result memory, and runs at one access per cycle after a start-up of three cycles. The table gives measured figures from the unit testbench, counted from the cycle the request is taken to the ``done_o`` pulse.

.. list-table::
   :header-rows: 1

   * - Copy
     - Reads
     - Writes
     - Cycles
   * - IPv4 leaf array, 64 elements, aligned
     - 4
     - 4
     - 11
   * - IPv4 leaf array, 63 elements with an insert at 30, source and destination at row offsets 5 and 9
     - 6
     - 5
     - 12
   * - Result array, 255 entries, aligned
     - 32
     - 32
     - 66
   * - Result array, 254 entries with an insert at 100, offsets 3 and 6
     - 34
     - 33
     - 70
   * - Bitmap array, 64 elements
     - 64
     - 64
     - 131
   * - Bitmap array, 64 elements with element 20 removed
     - 63
     - 63
     - 127

With lookups in three of four cycles on every memory the copier gets about one bus slot in four. The plain 64-element IPv4 leaf, 255-entry result and 64-element bitmap copies then take about 35, 260 and 510 cycles.

Assertions
~~~~~~~~~~

Besides the request rules above, the copier asserts that:

- at most one copy is in flight, and a request is held until taken;
- every enabled unit of every write lies inside the destination range;
- the ring never holds more than 48 units, counting pieces in flight;
- every read is answered in the next cycle, and ``done_o`` follows the answer to the last write with the ring drained.

Verification
------------

The unit testbench (``dv/unit/copy``) builds the 20 banks, the root table, the result memory, the bus and the copier, and drives them from C++. Memory contents start random, loaded by backdoor into the RAMs and into a C++ array model. The testbench runs:

- the costed copies above, and corner cases (count 0, removes down to empty, edits at the first and last element, arrays at the ends of memory, source and destination sharing rows);
- random copies of every element size and of result arrays, with insert, remove or none at the first, middle or last element and at random alignments;
- random lookups that occupy each memory in 0 to 95 percent of cycles and stall the update ports;
- random reads and writes from the engine and allocator slots, aimed at the rows that the running copy shares with other data, and at the root table;
- a reset after every 250 copies, most of them in the middle of a copy, with a copy and direct accesses offered in the first cycle after it.

The reference copy is an element-wise edit of the model array. Every copier write is checked unit by unit against it as it is taken, and a write outside the destination fails at once. After each copy the destination rows and one row on each side are read back by backdoor. Every lookup and every bus read is checked against the model in the cycle after it, and the testbench checks the one-grant rule, the ready rule, the one-cycle answer and a round-robin wait of at most two grants. At the end every RAM and root valid flop is compared with the model. ``make -C dv/unit/copy BUILD=<dir> run`` runs four seeds of 1,000 random copies each, with assertions on and from random initial state, and all of them pass.

We also synthesized the copier and the bus arbiter alone with the project's ASAP7 flow at 400 MHz, with 500 ps of input and output delay on every port. The copier (about 38,000 cells, most of them the ring) has 973 ps of setup slack at the slow corner, and the arbiter 984 ps. The node bank, root table and result memory were elaborated but not synthesized on their own, and nothing was placed.
