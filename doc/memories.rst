Memories, update bus and array copier
=====================================

Every node bank, the root table and the result memory is a set of single-port RAMs behind one wrapper with a lookup port and an update port. The lookup port always wins. The update engine and the array copier reach the update ports over one bus row shared by every memory, each allocator sequencer has a narrow link path to its own memory, and the copier moves whole arrays a row at a time. All RAMs are instances of ``pys_lpm_ram_sp``, which returns read data in the cycle after the read and holds it only for that cycle.

Memory wrappers
---------------

The update port of every wrapper is a valid and ready handshake. The request itself comes from one of two sets of inputs. The bus row (``bus_*``) is the same set of nets at every memory and carries the engine's or the copier's request. The link port (``link_*``) is the wrapper's own path from its allocator sequencer. ``up_link_i`` says which of the two is taken and ``up_tag_i`` gives the source. A request taken in cycle t is placed in the wrapper's update register and performed in the first cycle from t+1 on in which ``lk_valid_i`` is low. A write enables all of its columns or lanes in that one cycle, and a read reads the whole row. Requests are performed in the order they were taken, because the register holds one request and takes the next only as the held one is performed.

- ``up_ready_o`` is ``!held || !lk_valid_i``. It depends only on the update register and on ``lk_valid_i``, which the lookup pipeline drives from a register, so the bus sees it early in the cycle.
- ``up_link_i``, ``up_tag_i``, the bus row and the link port are read only in a cycle in which the request is taken. The bus row carries requests for other memories in the other cycles, so a wrapper must never load from it without ``up_valid_i``.
- The response is valid in the cycle after the request was performed, for exactly one cycle, with the tag and write flag of the request. For a read the data is on the read data output in that same cycle. A write's response means that the write has been performed.
- ``up_stall_o`` is ``held && lk_valid_i``, high in every cycle in which the held request is not performed because of a lookup. The register block ORs it over the 22 memories for CNT_UPD_STALL.
- Read data carries the row read in the previous cycle, by whichever port read it.
- The tag is opaque to the wrapper. Its width is the parameter ``UpTagW`` (``UpdSrcW`` by default), and the bus uses the master's source number.

With the lookup side idle, a request taken in cycle t is performed in t+1 and answered in t+2, and the port takes a new request in every cycle. Reset empties the update register and clears the response.

The update register is kept once per column of a node bank and once per lane of the result memory. Each copy loads only the requests in which its column or lane takes part, so synthesis does not merge the copies, and no flop drives the address or enable pins of more than one column (2 macros) or one lane (24 macros). The root table keeps a single copy, which drives the 8 macros of its one RAM.

The choice between the bus row and the link port is made where the update register loads. Write flag, row and mask are chosen once per wrapper and then reach the column or lane copies. The data is chosen per column (unit c of the bus row or the link word) and per lane, as one more input of the load multiplexer that each copy already has.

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
     - Update request offered
   * - ``up_ready_o``
     - out
     - 1
     - Update request taken when valid
   * - ``up_link_i``
     - in
     - 1
     - Take the request from the link port when set, from the bus row when clear
   * - ``up_tag_i``
     - in
     - ``UpTagW``
     - Tag returned with the response
   * - ``bus_write_i``
     - in
     - 1
     - Write when set, read when clear
   * - ``bus_row_i``
     - in
     - 11
     - Row of the request
   * - ``bus_mask_i``
     - in
     - 16
     - Column enables of a write, ignored by a read
   * - ``bus_wdata_i``
     - in
     - 1,024
     - Unit c in bits [64c+63:64c]
   * - ``link_write_i``, ``link_row_i``, ``link_mask_i``
     - in
     - 1, 11, 16
     - Write flag, row and column enables of a link access
   * - ``link_word_i``
     - in
     - 64
     - Link word, written to every enabled column
   * - ``up_rsp_valid_o``
     - out
     - 1
     - Response to the request performed in the previous cycle
   * - ``up_rsp_tag_o``, ``up_rsp_write_o``
     - out
     - ``UpTagW``, 1
     - Tag and write flag of that request
   * - ``up_stall_o``
     - out
     - 1
     - Held request refused in this cycle because of a lookup read
   * - ``rdata_o``
     - out
     - 1,024
     - Row read in the previous cycle

A write with an empty mask must never be offered.

Root table
~~~~~~~~~~

``pys_lpm_root_table`` keeps 8,192 entries of ``root_entry_t`` (65 bits) in one RAM (``u_ram``) and one valid flop per entry. Reset clears the flops and leaves the RAM alone. A performed write stores the entry and sets its flop. A read registers the flop of the entry it reads, and ``rdata_o`` is all zero when that flop was clear, so a table that has never been written reads as empty. No access clears a flop, and the engine empties a table by writing a zero entry.

The ports follow the node bank, with ``lk_index_i`` and ``bus_index_i`` (13 bits) in place of the rows, ``bus_wdata_i`` of 65 bits and no mask. The allocator never writes the root table, so it has no link port and no ``up_link_i``.

With ``PYS_LPM_BACKDOOR`` defined the module also exports ``pys_lpm_root_valid_peek(index, valid)`` for the testbench and registers its scope as kind ``root_table``.

Result memory
~~~~~~~~~~~~~

``pys_lpm_result_mem`` holds 393,216 next hops of 20 bits in eight lanes of 49,152 x 20 (``g_lane[k].u_ram``). Entry i sits in row i[18:3] of lane i[2:0]. A lookup enables only the lane of its entry and returns the 20-bit next hop on ``lk_rdata_o`` in the next cycle. The update port works on whole rows. It has the handshake, tag and response ports of the node bank, with these differences.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lk_index_i``
     - in
     - 19
     - Entry index of the lookup, below 393,216
   * - ``lk_rdata_o``
     - out
     - 20
     - Entry read in the previous cycle
   * - ``bus_row_i``, ``link_row_i``
     - in
     - 16
     - Row of the request
   * - ``bus_mask_i``, ``link_mask_i``
     - in
     - 8
     - Lane enables of a write
   * - ``bus_wdata_i``
     - in
     - 160
     - Lane k in bits [20k+19:20k]
   * - ``link_word_i``
     - in
     - 40
     - Link pair, bits [19:0] to every enabled even lane and bits [39:20] to every enabled odd lane
   * - ``up_rdata_o``
     - out
     - 160
     - All lanes of the row read in the previous cycle

Update access paths
-------------------

``pys_lpm_upd_arb`` connects the update engine, the array copier and the 21 allocator sequencers to the update ports of the 22 memories. The engine and the copier share one bus row (``upd_bus_t``), which carries at most one of their requests per cycle and goes to every memory. Each allocator sequencer has a link path (``upd_link_t``) to its own memory. Every memory gets its own grant, which says whether it takes a request in this cycle, from which of the two inputs and for which source.

The engine and the copier each address one memory at a time, so a copy of their 1,024-bit write data per memory bought nothing but cells. The allocator writes only link words, so its path is 64 bits wide (40 for the result memory). Allocator accesses to different memories are still taken in the same cycle, together with one engine or copier access, and a memory that the lookups are using holds up no other memory.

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
   * - ``bus_o``
     - out
     - ``upd_bus_t``
     - Bus row to every memory, the engine or copier request granted in this cycle
   * - ``link_o[m]``
     - out
     - 21 x ``upd_link_t``
     - Link access of allocator port m, to memory m
   * - ``mem_up_valid_o[t]``, ``mem_up_ready_i[t]``
     - out, in
     - 22 each
     - Grant and ready of memory t
   * - ``mem_up_link_o[t]``
     - out
     - 21
     - Memory t takes ``link_o[t]`` rather than the bus row
   * - ``mem_up_tag_o[t]``
     - out
     - 22 x ``UpdSrcW``
     - Source of the request granted to memory t
   * - ``mem_rsp_valid_i[t]``, ``mem_rsp_tag_i[t]``, ``mem_rsp_write_i[t]``, ``mem_rdata_i[t]``
     - in
     - 22 each
     - Answer of memory t, with the source tag and write flag of its request and the row read, zero above the memory's width

Memory t is bank t for t below 20, the result memory for t = 20 and the root table for t = 21. The allocator port of memory m serves memory t = m.

.. list-table:: Bus records
   :header-rows: 1
   :widths: 20 40 40

   * - Field
     - ``upd_bus_t`` (bus row)
     - ``upd_link_t`` (link path)
   * - ``write``
     - write when set, read when clear
     - write when set, read when clear
   * - ``row``
     - bank row, root index or result row (16 bits)
     - bank row or result row (16 bits)
   * - ``mask``
     - column or lane enables (16 bits)
     - the one column, or the two lanes of the pair (16 bits)
   * - data
     - ``wdata``, 1,024 bits, laid out as in ``upd_req_t``
     - ``word``, 64 bits, the unit or (bits [39:0]) the lane pair

Neither record carries a source or a target. The source goes with the grant on ``mem_up_tag_o``, and the target is implied by which memory is granted.

The memory wrappers keep the update port contract given under Memory wrappers.

Arbitration
~~~~~~~~~~~

The bus row belongs to one of the two bus masters in every cycle, the one named by ``row_owner_q``. The row carries the owner's request (write flag, row, mask and write data) in every cycle, whether or not a memory takes it, and the other master cannot be taken in that cycle. Ownership passes to the other master for the next cycle when that master has a request and the owner either is taken in this cycle or has no request. Otherwise it stays. ``row_owner_q`` is reset to the engine.

Each memory picks one request among its candidates, in round-robin order over the engine, the copier and its allocator port, and is granted that pick when it is ready and the first cycle after reset has passed. The candidates of memory t are:

- the request of allocator port t;
- the request of the row owner, when it is aimed at memory t and the one-memory rule below lets it go.

A request of the master without the row, or one that the one-memory rule holds back, is a candidate nowhere. A memory is granted only when it is ready, so every grant is taken, and the round-robin pointer of a memory moves past the source it granted.

The bounds below follow from these rules and are what the proof checks.

- A waiting allocator port is taken within three ready cycles of its memory. In every ready cycle in which it waits the memory grants the engine or the copier. After the engine the pointer stands at the copier and after the copier at the allocator, so at most the engine and then the copier are taken ahead of it.
- The row owner is taken within two ready cycles of its memory in which the one-memory rule lets it go. Only the allocator port competes with it there, and once that port has been granted the pointer stands at the engine, which the owner follows before the allocator whichever master it is.
- A master without the row gets it in the cycle after the owner is taken or drops its request, and keeps it until it is taken itself. While it waits, the other master is therefore taken at most once.

The row owner is decided one cycle ahead, so the row select comes from a flop (see Timing). The price is one cycle whenever a master starts to request while the other one owns an idle row. When both request all the time they take the row in turns, one access each in two cycles at best.

The engine and the copier may each have requests outstanding at one memory at a time. A request of theirs to another memory waits until every answer to their earlier requests has arrived, and it may go in the cycle in which the last answer arrives. Every answer to the engine or the copier therefore comes from one memory, in the order of the requests, at most one per cycle, with no buffering on the path. The engine's fence counts one write answer per cycle and the copier matches its read pieces to its answers in order, so both depend on this. A move to another memory costs the master one or two cycles. The copier addresses one memory at a time and waits for its last answer at each switch, which a group move between two banks does once per row. Answers are routed by their source tag, and an allocator answer from memory m goes to allocator port m. The answers to the engine and the copier can arrive in the same cycle from two memories, so each of them keeps its own AND-OR over the memories' read data.

The engine and the copier are together taken at most once per cycle. The engine's direct writes during a build and a running copy therefore share the bus row, and a copy costs more cycles than the table under Cost gives while the engine accesses the memories beside it.

For a read, ``rdata`` holds the bank row, the root entry in bits [64:0] or the eight result lanes in bits [159:0], zero above. No request is taken in reset or in the first cycle after it.

Link path
~~~~~~~~~

``link_o[m]`` carries write flag, row and mask of allocator port m and the first unit (bits [63:0]) of its write data, or the first lane pair (bits [39:0]) for the result memory. An allocator write repeats its link word in every unit of the row, or in every lane pair, so nothing is lost, and the arbiter asserts the repetition (``link_repeat_a``). The link path has no multiplexer, because port m only ever reaches memory m.

Timing
~~~~~~

The bus row is not registered between the arbiter and the memories. It is a two-way multiplexer of the engine's and the copier's request registers, selected by ``row_owner_q``, and it ends in the update registers of the wrappers, which serve as the register stage of the bus. The select therefore settles at the start of the cycle. The long parts of the path are the fan-out of ``row_owner_q`` to about 1,060 multiplexer inputs and the row itself, which has about 22 loads per bit spread over the memories. We leave their buffering to synthesis and placement rather than copy the row in the RTL, where synthesis would merge the copies.

The grant of memory t is built from the target and one-memory rule of the engine and of the copier, the request of allocator port t, the pointer of memory t and the wrapper's ready. These all come from flops, and no grant depends on a pick in another memory. Each of the two masters is matched against allocator port t from its own request, and ``row_owner_q`` enters only in the last gate of the grant, so the grants and the ready of the engine and the copier do not wait for the buffers of its wide fan-out. The ready of the engine or the copier is the grant of the owner's own memory, gated by ownership.

A register on the row would add a cycle to every access. Because a wrapper knows only in the cycle itself whether the lookups leave it free, a registered row would also need a second held entry in every wrapper to keep one access per cycle into one memory. The arbiter's own timing from ``make -C syn synth DESIGN_NAME=pys_lpm_upd_arb`` is given in the implementation notes under Unit runs.

Proof
~~~~~

``make formal`` proves the arbiter unbounded with two banks (``NumBanks`` set to 2, so four memories), against memory models that keep the contract above and load from the bus row or the link port as ``mem_up_link_o`` says. Each property is also a concurrent assertion in ``pys_lpm_upd_arb``:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Property
     - Concurrent SVA
   * - Every grant is taken and goes to the memory its request is aimed at
     - ``offer_taken_a``, ``bus_routed_a``
   * - A grant carries the request of the granted master, on the bus row with its tag or on the link path
     - ``bus_owner_a``, ``link_routed_a``, ``link_repeat_a``
   * - The engine and the copier are never both taken in one cycle, and only the row owner is taken
     - ``one_bus_take_a``, ``owner_only_a``
   * - The engine and the copier have requests outstanding in one memory at most, and their answers carry the data of that memory
     - ``eng_one_memory_a``, ``copy_one_memory_a``, ``eng_answer_target_a``, ``copy_answer_target_a``
   * - Allocator answers go to the port of their memory, with its data
     - ``alloc_answer_routed_a``
   * - A waiting allocator port is taken within three ready cycles of its memory
     - ``alloc_served_a``
   * - The row owner is taken within two ready cycles of its memory in which the one-memory rule lets it go
     - ``owner_served_a``
   * - A waiting master sees the other master taken at most once before it is taken
     - ``row_turn_a``

Array copier
------------

``pys_lpm_copy`` takes one ``copy_req_t`` at a time on a valid and ready handshake, runs it over the bus as source ``UpdSrcCopy`` and pulses ``done_o`` for one cycle when the response to its last write arrives. That pulse is the engine's write fence. ``copy_ready_o`` is low while a copy is in flight, in reset and in the first cycle after reset.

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
     - Bus response to source 1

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
- An issued piece waits in a queue of four until the response to its read arrives, is captured in that cycle, and is rotated into a ring of 64 slots in the next cycle. The new element leaves the queue in the cycle after it is issued.
- The ring is filled from the column of ``dst_addr`` onwards, so a full ring row is exactly one destination row. The first row's slots below that column are never written to the RAM.
- A full ring row is written with a mask that enables only the units inside the destination range, which protects neighbouring arrays that share the first and last rows.
- The part-filled last row is written once the source is exhausted.

A piece is issued only when the ring has room for it after every piece already in flight, which bounds the ring to 64 slots. Writes have priority over reads on the copier's own request, except that a read already offered stays offered until it is taken, as the bus requires.

Responses come back in order but after a varying number of cycles. The queue therefore holds each read piece until its response, and the new element is issued only when no read is in the queue. Otherwise a read response could arrive while the new element still waits at the head of the queue, and its data would be lost. The fence counts the writes in flight (at most two) and pulses ``done_o`` with the response that brings the count to zero after the last write.

The ring holds four bank rows. A row read in cycle t can be written from t+4 at the earliest, so with three rows a bitmap copy would stall one cycle in every seven. Four rows keep it at one access per cycle.

A row that holds both the end of the head and the start of the tail is read twice, so an edit in the middle of a row costs one extra read. Removing a whole 16-unit element never reads its row.

Cost
~~~~

Without lookup load a copy of n units costs about ``2 * ceil(n / 16)`` bus accesses in a bank, or ``2 * ceil(n / 8)`` in the result memory, and runs at one access per cycle after a start-up of two to four cycles. The table gives figures from the unit testbench (``make -C dv/unit/copy run``), counted from the cycle the request is taken to the ``done_o`` pulse. The first copy after reset costs one cycle more than it would on a row it already owns, because the row starts with the engine.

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
     - 15
   * - Result array, 255 entries, aligned
     - 32
     - 32
     - 66
   * - Result array, 254 entries with an insert at 100, offsets 3 and 6
     - 34
     - 33
     - 72
   * - Bitmap array, 64 elements
     - 64
     - 64
     - 130
   * - Bitmap array, 63 elements with an insert at 20
     - 63
     - 64
     - 130
   * - Bitmap array, 64 elements with element 20 removed
     - 63
     - 63
     - 129

With lookups in three of four cycles on every memory the copier gets about one bus slot in four. The plain 64-element IPv4 leaf, 255-entry result and 64-element bitmap copies then take 32 to 36, 249 to 259 and 506 to 515 cycles on average over the four seeds.

Assertions
~~~~~~~~~~

Besides the request rules above, the copier asserts that:

- at most one copy is in flight, and a request is held until taken;
- every enabled unit of every write lies inside the destination range;
- the ring never holds more than 64 units, counting pieces in flight;
- a read response arrives only for a read piece at the head of the queue, the queue never overflows, and the new element is issued only into an empty queue;
- ``done_o`` comes with the response to the last write in flight, with the ring drained.

Verification
------------

The unit testbench (``dv/unit/copy``) builds the 20 banks, the root table, the result memory, the bus and the copier, and drives them from C++. Memory contents start random, loaded by backdoor into the RAMs and into a C++ array model. The testbench runs:

- the costed copies above, and corner cases (count 0, removes down to empty, edits at the first and last element, arrays at the ends of memory, source and destination sharing rows);
- random copies of every element size and of result arrays, with insert, remove or none at the first, middle or last element and at random alignments;
- random lookups that occupy each memory in 0 to 95 percent of cycles and stall the update ports;
- random reads and writes from the engine and allocator slots, aimed at the rows that the running copy shares with other data, and at the root table;
- a reset after every 250 copies, most of them in the middle of a copy, with a copy and direct accesses offered in the first cycle after it.

The testbench keeps its own model of the port contract: one held request per memory, performed in the first cycle without a lookup and answered in the next. It checks every ``up_ready_o`` and ``up_stall_o`` against that model, and fails a seed in which some memory never stalls, and every response of every master in the cycle it is due, with the read data of the model. The reference copy is an element-wise edit of the model array. Every copier write is checked unit by unit against it as it is taken and applied to the model when it is performed, and a write outside the destination fails at once. After each copy the destination rows and one row on each side are read back by backdoor. Every lookup is checked against the model in the cycle after it, and the testbench checks the one-grant rule, the one-memory rule and at most one response per master per cycle. It keeps its own row owner by the rule under Arbitration and checks that only the owner is taken, that the owner waits at most one ready cycle of its memory in which it may go, that a waiting master sees the other one taken at most once, and that the allocator slot waits at most two ready cycles. ``done_o`` must come with the response to the copier's last write. At the end every RAM and root valid flop is compared with the model. ``make -C dv/unit/copy BUILD=<dir> run`` runs four seeds of 1,000 random copies each, with assertions on and from random initial state, and all of them pass.
