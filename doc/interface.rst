Interface of pys_lpm_top
========================

The block looks up the longest matching prefix of a destination address in one of 8,192 route tables (two families times 4,096 VRFs). It accepts one lookup in every cycle with no backpressure and returns each result exactly 46 cycles later. Route inserts and deletes arrive as commands on an AXI4-Stream port and each one returns a completion, in command order, on a second AXI4-Stream port. Everything is synchronous to ``clk_i`` and reset by the active-low asynchronous ``rst_ni``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously by the system, also the ARESETn of both AXI4-Stream ports, so the command source and the completion sink are reset with the block
   * - ``lkp_valid_i``
     - in
     - 1
     - A lookup is presented in this cycle
   * - ``lkp_family_i``
     - in
     - 1
     - 0 for IPv4, 1 for IPv6
   * - ``lkp_vrf_i``
     - in
     - 12
     - VRF of the lookup
   * - ``lkp_addr_i``
     - in
     - 128
     - Destination address. An IPv4 address is placed in bits [127:96] and bits [95:0] are ignored.
   * - ``lkp_tag_i``
     - in
     - 16
     - Returned unchanged with the result
   * - ``res_valid_o``
     - out
     - 1
     - A result is presented in this cycle
   * - ``res_tag_o``
     - out
     - 16
     - Tag of the lookup
   * - ``res_next_hop_o``
     - out
     - 20
     - Next-hop index of the longest matching prefix, zero on a miss
   * - ``res_length_o``
     - out
     - 8
     - Length of the longest matching prefix, zero on a default or a miss
   * - ``res_status_o``
     - out
     - 2
     - 0 miss, 1 default, 2 hit
   * - ``s_axis_cmd_tvalid_i``
     - in
     - 1
     - Command beat valid
   * - ``s_axis_cmd_tready_o``
     - out
     - 1
     - Command beat accepted when high together with valid
   * - ``s_axis_cmd_tdata_i``
     - in
     - 64
     - Command beat
   * - ``s_axis_cmd_tlast_i``
     - in
     - 1
     - Last beat of a command
   * - ``m_axis_cpl_tvalid_o``
     - out
     - 1
     - Completion valid
   * - ``m_axis_cpl_tready_i``
     - in
     - 1
     - Completion taken when high together with valid
   * - ``m_axis_cpl_tdata_o``
     - out
     - 64
     - Completion
   * - ``m_axis_cpl_tlast_o``
     - out
     - 1
     - Always high, a completion is one beat
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt
   * - ``table_version_o``
     - out
     - 32
     - Number of commits since reset

Lookups
-------

A lookup is taken in every cycle in which ``lkp_valid_i`` is high. Its result is presented in the 46th cycle after it: a lookup presented in cycle t has ``res_valid_o`` high in cycle t+46, and results leave in the order the lookups arrived. The latency does not depend on the key, the family, the VRF or the table.

The result is the longest prefix of the lookup's table that matches the address. A prefix of length n matches when its first n bits equal the first n bits of the address, counting from bit 127 of ``lkp_addr_i`` for both families.

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``res_status_o``
     - ``res_next_hop_o``
     - ``res_length_o``
   * - A prefix of length 1 or more matches
     - 2 (hit)
     - its next hop
     - its length
   * - Only the /0 route matches
     - 1 (default)
     - next hop of the /0 route
     - 0
   * - Nothing matches
     - 0 (miss)
     - 0
     - 0

Commands
--------

A command is two beats for IPv4 and three for IPv6, with ``s_axis_cmd_tlast_i`` high on the last. Beat 0 is the header and the following beats carry the prefix, most significant half first.

.. list-table:: Command header (beat 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [63:60]
     - opcode
     - 1 insert, 2 delete, any other value is malformed
   * - [59]
     - family
     - 0 IPv4, 1 IPv6
   * - [58:56]
     - reserved
     - ignored
   * - [55:48]
     - length
     - prefix length, at most 32 for IPv4 and 128 for IPv6
   * - [47:36]
     - vrf
     - VRF of the table
   * - [35:20]
     - tag
     - returned in the completion
   * - [19:0]
     - next hop
     - next-hop index for an insert, ignored for a delete

Beat 1 carries prefix bits [127:64]. An IPv4 prefix sits in bits [63:32] of beat 1, and bits [31:0] of beat 1 are ignored. Beat 2, for IPv6 only, carries prefix bits [63:0]. Bits of the prefix beyond its length are cleared by the block, so 10.1.2.3/8 is the route 10.0.0.0/8.

A command is malformed, and completes with status malformed without any change, when any of these holds:

- the opcode is neither insert nor delete;
- the length exceeds 32 for IPv4 or 128 for IPv6;
- ``s_axis_cmd_tlast_i`` is high on a beat before the last beat of the command's family;
- ``s_axis_cmd_tlast_i`` is low on the command's last beat. The block then discards beats up to and including the next beat with ``s_axis_cmd_tlast_i`` high, and the command completes once.

Fields of a malformed header, the tag included, are taken as they arrived.

Insert adds the prefix with its next hop, or replaces the next hop of a prefix that is already present. Delete removes the prefix. The /0 route is a prefix like any other and lives in the table's root entry.

Completions
-----------

Each command produces exactly one completion beat, in command order, with ``m_axis_cpl_tlast_o`` high. The block holds a completion until ``m_axis_cpl_tready_i`` takes it. When completions back up, the block stops taking commands, and lookups are not affected.

.. list-table:: Completion beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [63:32]
     - version
     - table version after the command
   * - [31:19]
     - reserved
     - zero
   * - [18:16]
     - status
     - see below
   * - [15:0]
     - tag
     - tag of the command

.. list-table:: Completion status
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - inserted
     - the prefix was added
   * - 1
     - replaced
     - the prefix was present and its next hop now has the new value
   * - 2
     - deleted
     - the prefix was removed
   * - 3
     - not-found
     - a delete of a prefix that is not present, nothing changed
   * - 4
     - no-memory
     - a command that did not fit (an insert, or a delete that needs two large arrays in one full memory), nothing changed
   * - 5
     - malformed
     - see Commands, nothing changed
   * - 6
     - internal error
     - a well-formed command abandoned because the engine found an inconsistency (see Internal errors), nothing changed

Code 7 is not used. Inserted, replaced and deleted each commit one new table version. The other statuses commit nothing and report the current version.

Table versions and ordering
---------------------------

``table_version_o`` counts commits since reset and starts at zero. It takes its new value in the cycle after the commit is written. Commits are at least 46 cycles apart.

Let v(c) be the value of ``table_version_o`` in cycle c. A lookup presented in cycle t returns the longest match over the tables of some version v with v(t) <= v <= v(t+46). Because commits are spaced by the pipeline latency, at most two versions lie in that range, and a lookup never sees part of a command. Lookups presented later never reflect an older version than lookups presented earlier.

These rules settle the cases in which requests meet on one resource:

- A lookup and a commit on the same node, array or root entry: the lookup returns the result of the version before or after the commit, as above.
- Two commands on the same prefix, VRF or root entry: they take effect in command order, each on the table the previous one left. Their completions leave in that order.
- A delete and an insert on the same VRF root, including the /0 route: in command order, as above. A lookup to that VRF sees the table before or after each of them.
- A lookup to a VRF whose root is being replaced sees the old root or the new one, never a mix.
- Lookups have priority for every memory, so a command can wait for idle cycles but a lookup never waits.

Registers
---------

Software reaches the block through an APB4 slave on ``clk_i`` with 12-bit byte addresses and 32-bit registers. The C header ``sw/pys_lpm_regs.h`` holds the offsets, field positions, reset values and access masks of this map.

A transfer is decoded in its setup phase and completes in its first access cycle, with no wait states. A transfer completes with ``pslverr_o`` high when its address is not the word address of a register below (every address with ``paddr_i[1:0]`` not zero is among these), or when it writes a register whose fields are all RO. A transfer with an error changes nothing and reads zero. ``pprot_i`` is ignored. Reserved bits read as zero and ignore writes.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RO
     - Read only. A write to a register with only RO fields completes with an error.
   * - RW
     - Read and write. Only the bytes enabled by ``pstrb_i`` change.
   * - W1C
     - Writing one to a bit in a byte enabled by ``pstrb_i`` clears it, and writing zero has no effect. An event that sets the bit in the cycle of the clear wins over the clear.
   * - REARM
     - Reads a low-water mark. Any write sets the mark to the free count, whatever the data and strobes.

.. list-table:: Register map
   :header-rows: 1
   :widths: 11 16 16 7 8 9 33

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - STATUS
     - ENGINE_BUSY
     - 0
     - RO
     - 0
     - The update engine holds a command, a completion or a free
   * - 
     - 
     - SWEEP_DONE
     - 1
     - RO
     - 0
     - The allocator sweep after reset is done and commands are accepted
   * - 
     - 
     - ALLOC_IDLE
     - 2
     - RO
     - 0
     - The allocator has no operation, tail or refill in progress and its reclamation queue is empty
   * - 
     - 
     - CMD_LEVEL
     - 6:4
     - RO
     - 0
     - Commands waiting in the command queue, 0 to 4
   * - 
     - 
     - CPL_LEVEL
     - 11:8
     - RO
     - 0
     - Completions waiting in the completion queue, 0 to 8
   * - 
     - 
     - RECLAIM_LEVEL
     - 21:16
     - RO
     - 0
     - Deferred frees waiting in the reclamation queue, 0 to 32
   * - 0x004
     - VERSION
     - VALUE
     - 31:0
     - RO
     - 0
     - Table version, the value of ``table_version_o``
   * - 0x008
     - ERR_STATUS
     - NO_MEMORY
     - 0
     - W1C
     - 0
     - A command completed with status no-memory
   * - 
     - 
     - MALFORMED
     - 1
     - W1C
     - 0
     - A command completed with status malformed
   * - 
     - 
     - ENGINE
     - 2
     - W1C
     - 0
     - The update engine detected an internal error (update engine section, Internal errors).
   * - 
     - 
     - ALLOC
     - 3
     - W1C
     - 0
     - The allocator detected an internal error (allocator section, Internal errors).
   * - 0x00C
     - IRQ_ENABLE
     - same as ERR_STATUS
     - 3:0
     - RW
     - 0
     - Interrupt enable of each ERR_STATUS bit
   * - 0x010
     - IRQ_STATUS
     - same as ERR_STATUS
     - 3:0
     - RO
     - 0
     - ERR_STATUS and IRQ_ENABLE, bit by bit
   * - 0x014
     - ERR_FIRST
     - TAG
     - 15:0
     - RO
     - 0
     - Command tag of a no-memory or malformed error, zero for ENGINE and ALLOC
   * - 
     - 
     - KIND
     - 18:16
     - RO
     - 0
     - 0 none, 1 no-memory, 2 malformed, 3 engine, 4 allocator
   * - 
     - 
     - VALID
     - 31
     - W1C
     - 0
     - The record holds an error. Writing one clears the whole record.
   * - 0x018
     - ERR_LAST
     - TAG, KIND, VALID
     - as ERR_FIRST
     - as ERR_FIRST
     - 0
     - The latest error, in the format of ERR_FIRST
   * - 0x100 + 4n
     - BANK_FREE[n], n = 0 to 19
     - UNITS
     - 15:0
     - RO
     - 32,768
     - Free 64-bit units in node bank n
   * - 0x180 + 4n
     - BANK_LOW[n], n = 0 to 19
     - UNITS
     - 15:0
     - REARM
     - 32,768
     - Lowest BANK_FREE[n] since reset or since the last write
   * - 0x200
     - RESULT_FREE
     - ENTRIES
     - 18:0
     - RO
     - 393,216
     - Free entries in the result memory
   * - 0x204
     - RESULT_LOW
     - ENTRIES
     - 18:0
     - REARM
     - 393,216
     - Lowest RESULT_FREE since reset or since the last write
   * - 0x300 + 8c
     - CNT_*_LO, c = 0 to 12
     - VALUE
     - 31:0
     - RO
     - 0
     - Bits 31:0 of counter c. The read latches bits 47:32 of the same counter.
   * - 0x304 + 8c
     - CNT_*_HI, c = 0 to 12
     - VALUE
     - 15:0
     - RO
     - 0
     - Bits 47:32 of counter c as latched by the last read of its CNT_*_LO

Status, version and free counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

STATUS, VERSION and the free counts are registered once on their way to the APB4 port, so a read set up in cycle t returns the values of cycle t-1. A free count leaves out the ready blocks that the allocator holds (21 units of a bank, 42 result entries), so an idle empty block reads that much below the reset value once the sweep is done. An allocation lowers a count by its own size, and the unused part of the block it is cut from counts as free throughout. When the allocation is served from a ready block, the count first rises by the rest of that block and then falls by the size of the block when the allocator refills it. A freed block counts as free once it leaves the reclamation queue, so after a copy-on-write the count stays below what the live tables leave free until the old blocks are reclaimed.

A low-water mark takes the free count whenever the count drops below it. A write sets the mark to the count that a read set up in the access cycle of the write would return, and from the next cycle on the mark follows the count down again.

Counters
~~~~~~~~

The 13 counters are 48 bits wide, count up from zero after reset and wrap to zero. Only reset clears them.

.. list-table:: Counters
   :header-rows: 1
   :widths: 6 12 28 54

   * - c
     - CNT_*_LO
     - Counter
     - Event counted
   * - 0
     - 0x300
     - CNT_LKP_IPV4_MISS
     - An IPv4 lookup result with status miss
   * - 1
     - 0x308
     - CNT_LKP_IPV4_DEFAULT
     - An IPv4 lookup result with status default
   * - 2
     - 0x310
     - CNT_LKP_IPV4_HIT
     - An IPv4 lookup result with status hit
   * - 3
     - 0x318
     - CNT_LKP_IPV6_MISS
     - An IPv6 lookup result with status miss
   * - 4
     - 0x320
     - CNT_LKP_IPV6_DEFAULT
     - An IPv6 lookup result with status default
   * - 5
     - 0x328
     - CNT_LKP_IPV6_HIT
     - An IPv6 lookup result with status hit
   * - 6
     - 0x330
     - CNT_CMD_INSERTED
     - A completion with status inserted
   * - 7
     - 0x338
     - CNT_CMD_REPLACED
     - A completion with status replaced
   * - 8
     - 0x340
     - CNT_CMD_DELETED
     - A completion with status deleted
   * - 9
     - 0x348
     - CNT_CMD_NOT_FOUND
     - A completion with status not-found
   * - 10
     - 0x350
     - CNT_CMD_NO_MEMORY
     - A completion with status no-memory
   * - 11
     - 0x358
     - CNT_CMD_MALFORMED
     - A completion with status malformed
   * - 12
     - 0x360
     - CNT_UPD_STALL
     - A cycle in which at least one memory (the root table, a node bank or the result memory) holds an update request that it does not perform in that cycle because the lookup side uses that memory. The cycle counts once however many memories wait. Waits for the update arbiter, the copier or the allocator are not counted, so without lookups the counter never moves.

A lookup result presented on ``res_valid_o`` in cycle t is counted by every read set up in cycle t+2 or later, and by none set up earlier. The same holds for a stall cycle t of CNT_UPD_STALL. A command is counted when its completion enters the completion queue, which is before the completion is presented at the port, so every completion taken at the port in cycle t is counted by a read set up in cycle t+2 or later. A completion with status internal error is counted by none of the counters.

A wide counter is read low word first. The read of CNT_*_LO returns bits 31:0 and latches bits 47:32 of the same counter from the same cycle, and CNT_*_HI returns the latched bits. The pair is therefore consistent when software reads the low word and then the high word of a counter, whatever the other transfers in between, unless another read of the same low word comes between them.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

An error sets its ERR_STATUS bit, which stays set until software writes one to it. A no-memory or malformed error is raised when the completion enters the completion queue, in the cycle in which its CNT_CMD_* counter counts it, so a read set up in cycle t+2 or later sees the error of a completion taken at the port in cycle t. ``irq_o`` is high while any bit of IRQ_STATUS is set. It comes from a flop, rises in the cycle after the one in which an enabled bit is set, and falls in the cycle after the write that clears or disables the last enabled bit. Enabling a bit that is already set raises ``irq_o`` in the cycle after the write.

ERR_LAST takes every error. ERR_FIRST takes an error only while its VALID bit is clear, so it keeps the first error since reset or since software last cleared it. When a clear of a record meets a new error in the same cycle, the record takes the new error. When several errors arrive in one cycle, both records take the one with the lowest kind, and every ERR_STATUS bit of them is set.

Internal errors
~~~~~~~~~~~~~~~

ERR_STATUS.ENGINE and ERR_STATUS.ALLOC are set only by inconsistencies that correct operation never produces, such as a corrupt node met by a walk or a second free of one block. Software should treat either as fatal for the tables and reset the block. STATUS.ALLOC_IDLE is clear whenever the reclamation queue holds a free.

When the engine abandons a command for such an inconsistency, the command completes with status internal error and ERR_STATUS.ENGINE is set and recorded like any engine error (kind 3, tag zero). The completion itself sets no other ERR_STATUS bit, writes no record of its own and is not counted, so the tag of the abandoned command is seen only in the completion. Other internal errors of the engine set ERR_STATUS.ENGINE without affecting any completion.

Reset
-----

The block has one reset, and every unit and port is behind it. While ``rst_ni`` is low the block drops every lookup in flight, ``res_valid_o``, ``m_axis_cpl_tvalid_o``, ``s_axis_cmd_tready_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low, and ``table_version_o`` is zero. Reset empties every table, the command and completion queues and all memory management state, and returns every register to its reset value, the counters, error bits, records and interrupt enables included. A command that was partly transferred or in progress is lost and gets no completion. An APB4 transfer that is in its access phase when reset asserts does not complete and changes nothing.

From the first cycle after ``rst_ni`` rises, lookups are accepted and return miss until routes are loaded. ``s_axis_cmd_tready_o`` stays low while the block clears its memory management state, which takes at most 4,096 cycles, and then rises. An APB4 transfer set up in the first cycle after reset completes in the next cycle without wait states, and one whose setup phase falls in the last reset cycle completes in the second cycle after reset, with one wait state. Registers read their reset values until the units report new state (STATUS.SWEEP_DONE rises with ``s_axis_cmd_tready_o``). The contents of the memories before reset do not matter. The first command beat after reset is a header.

.. list-table:: What reset does to each unit
   :header-rows: 1
   :widths: 22 40 38

   * - Unit
     - In reset
     - After reset
   * - Intake, walk stages, result stage
     - Valid, read and pending flags cleared, lookups in flight dropped with no result
     - A lookup in the first cycle after reset is handled normally
   * - Root table
     - Valid flops cleared, so every table is empty. The RAM keeps its contents and is never read through a clear flop.
     - Lookups return miss until routes are loaded
   * - Node banks, result memory
     - Contents kept and unreachable
     - Only reached through root entries written after reset
   * - Update access bus
     - Nothing taken
     - Nothing taken in the first cycle after reset
   * - Command intake
     - Framer back to the header state, queue emptied, partial command lost
     - ``s_axis_cmd_tready_o`` low until the sweep is done, and always in the first cycle
   * - Update engine, array copier
     - Command, copy and commit in progress abandoned, table version zero
     - Idle, commands taken once the intake passes them on
   * - Completion queue
     - Emptied, ``m_axis_cpl_tvalid_o`` low
     - Completions only for commands accepted after reset
   * - Allocator
     - Free lists back to one block per memory, reclamation and tail queues emptied, ready blocks dropped
     - Sweep of the head bits, ``sweep_done`` 2,049 cycles after the first cycle with ``rst_ni`` high, ready blocks refilled after it
   * - Register block
     - Every register at its reset value, ``pready_o``, ``pslverr_o`` and ``irq_o`` low
     - Transfers accepted from the first cycle after reset

Capacity
--------

Node memory is 20 banks of 32,768 units of 64 bits, and the result memory holds 393,216 next hops. How many routes fit depends on how they cluster, as the specification explains. A command that does not fit completes with no-memory and changes nothing.
