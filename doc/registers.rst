Register block
==============

The register block (``pys_lpm_regs``) serves the APB4 port. Its map, field layout and the rules seen by software are in the Registers section of the interface specification. This note covers how the block is built and wired.

Structure
---------

Every status input is registered once on entry. This keeps the outputs of the other units off the decode and counter paths, and it is why a read returns the state of the cycle before its setup phase.

- Thirteen 48-bit counters (``pys_lpm_regs_counter``) increment on the registered events: lookup results split by family and status, completions split by status, and update stalls. A completion with status internal error has no counter.
- The stall flags of the 22 memories are registered one by one and ORed after the register, so CNT_UPD_STALL has the same two-cycle delay as the other counters and the wide OR sits between flops in this block.
- The address is decoded in the setup phase. The read word, ``pslverr_o`` and ``pready_o`` are registered at the end of that cycle, so all three APB4 outputs come from flops and no transfer needs a wait state. A register (``ready_q``) marks the access cycle, and a setup phase is recognised as ``psel_i`` high while ``ready_q`` is low. A setup phase that falls in reset is therefore decoded in the first cycle after reset, which costs that transfer one wait state.
- Writes take effect at the end of the access cycle. A read set up in the next cycle sees them.
- A read of a counter low word latches bits 47:32 of that counter into its own 16-bit register, and the high word reads it back. With one latch per counter, interleaved wide reads of different counters stay consistent. The 13 latches cost 208 flops.
- ERR_STATUS takes the OR of the clear and the new events in that order, so an event wins over a clear in the same cycle. ``irq_o`` is registered from the next-state values of ERR_STATUS and IRQ_ENABLE, so it changes in the cycle after the event or the write.
- The low-water marks compare the registered free counts with the marks in every cycle. A write to a mark loads the registered free count.

Register table and generated files
----------------------------------

The map is kept in one table, ``rtl/pys_lpm_regs.csv``, with a row per field (register, offset, count, stride, field, bits, access, reset, named values, description). ``sw/gen_regs.py`` checks it for overlapping fields, misaligned or duplicate offsets and reset values that do not fit, and writes two files that are committed with it:

- ``sw/pys_lpm_regs.h``, the C header for software, with offsets, field shifts and masks, reset values, a mask per access type and an X-macro list of every register, and the command opcodes and completion statuses, which the generator reads from the ``cmd_op_e`` and ``cpl_status_e`` enums of ``rtl/pys_lpm_pkg.sv``;
- ``rtl/pys_lpm_reg_pkg.sv``, the same constants as a SystemVerilog package, which the RTL uses for every offset, field position and reset value.

``python3 sw/gen_regs.py --check`` compares both files with what the table generates and fails when either is stale. The unit test runs it before its seeds. The decode of the RTL is written by hand against the package, so the unit and top-level tests, which take every offset, reset value and access mask from the header, are what check the RTL against the table.

Ports
-----

.. list-table:: Ports of ``pys_lpm_regs`` other than the APB4 port and ``irq_o``
   :header-rows: 1
   :widths: 24 6 12 58

   * - Port
     - Dir
     - Width
     - Driven in ``pys_lpm_top`` by
   * - ``res_valid_i``
     - in
     - 1
     - ``res_valid_o``
   * - ``res_family_i``
     - in
     - ``family_e``
     - ``lkp_family_i`` delayed by ``LookupLatency`` flops, because the result record carries no family
   * - ``res_status_i``
     - in
     - ``lkp_status_e``
     - Status of the result on ``res_valid_o``
   * - ``cpl_event_i``
     - in
     - 1
     - Completion handshake between the engine and the completion queue (``cpl_valid && cpl_ready``)
   * - ``cpl_status_i``, ``cpl_tag_i``
     - in
     - 3, 16
     - Status and tag of that completion
   * - ``engine_busy_i``
     - in
     - 1
     - ``busy_o`` of the update engine
   * - ``mem_stall_i``
     - in
     - 22
     - ``up_stall_o`` of each memory wrapper, node bank n at bit n, the result memory at bit 20 and the root table at bit 21
   * - ``engine_error_i``
     - in
     - 1
     - ``error_o`` of the update engine
   * - ``version_i``
     - in
     - 32
     - ``table_version_o``
   * - ``cmd_level_i``, ``cpl_level_i``
     - in
     - 3, 4
     - ``level_o`` of the command intake and of the completion queue
   * - ``reclaim_level_i``
     - in
     - 6
     - ``reclaim_level_o`` of the allocator
   * - ``sweep_done_i``, ``alloc_idle_i``
     - in
     - 1
     - ``sweep_done_o`` and ``idle_o`` of the allocator
   * - ``alloc_error_i``
     - in
     - 1
     - ``error_o`` of the allocator
   * - ``bank_free_units_i``
     - in
     - 20 x 16
     - ``bank_free_units_o`` of the allocator
   * - ``result_free_entries_i``
     - in
     - 19
     - ``result_free_entries_o`` of the allocator

Each of ``engine_error_i`` and ``alloc_error_i`` is high for one cycle per internal error that its unit detects, and sets ERR_STATUS.ENGINE or ERR_STATUS.ALLOC and both records with kind 3 or 4 and tag zero, like any other error event. A completion with status internal error on ``cpl_status_i`` counts nothing and raises no error, because the engine has already reported the abandoned command on ``engine_error_i``. We give it no counter of its own, since the block must be reset after it and ERR_STATUS.ENGINE already tells software that it happened. The conditions are listed under Internal errors in the allocator and update engine sections. None of them can be caused through the ports of ``pys_lpm_top``, because each one needs a corrupt memory or a unit that breaks its own handshake. The ENGINE and ALLOC paths through this block are therefore exercised by the register unit testbench, which drives these inputs directly, and the sources by the allocator and engine unit testbenches.

Assertions
----------

- On the APB4 port, ``penable_i`` is high only with ``psel_i``, an access phase follows a setup phase or a waited access phase, and address, direction, data and strobes hold through the access.
- ``pready_o`` is high only in an access phase, ``pslverr_o`` only with ``pready_o``, and a transfer with an error reads zero.
- The statuses on the event inputs are legal and the free counts stay within the sizes of the memories.
- ``irq_o`` equals the OR of ERR_STATUS and IRQ_ENABLE, and an ERR_STATUS bit is set only by an event.
- Each counter steps by exactly one on an event and holds otherwise.

Verification
------------

The unit testbench in ``dv/unit/regs`` drives ``pys_lpm_regs`` from C++ with assertions on and from random initial state. It compiles the C header and takes every offset, reset value and access mask from it. A cycle model written from the Registers section of the interface specification predicts ``prdata_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` in every cycle. Each seed runs:

- a read of every register from the first cycle after reset, compared with the header's reset values;
- a write of ones and one of zeros to every register, checking ``pslverr_o`` against the access type and the read-back of RW, W1C, REARM and reserved bits, and byte strobes on RW and W1C bits;
- each of the four error sources masked and enabled, both records, clears, a clear that meets a new error and errors that arrive together;
- completions with status internal error, which must leave every counter, ERR_STATUS, both records and ``irq_o`` untouched, then one stall cycle for each memory alone and three with every memory stalled, which must add exactly one to CNT_UPD_STALL per cycle;
- every unmapped word and a misaligned address in every register, read and written;
- 200,000 cycles of random events and APB4 traffic with a reset every 2,000 to 10,000 cycles. After half of the resets every counter starts just below a carry into its high word (set through the simulator's public signals after the last reset edge). Wide reads, alone or with the halves of two counters interleaved, are compared with an independent count of the events driven at the ports. Half of the resets cut off a transfer, and after each one a transfer is set up in the last reset cycle or in the first cycle after reset.

A seed fails when no wide read follows a carry. ``make run`` in that directory checks the generated files and runs eight named seeds.

The top-level tests in ``dv/tests/reg_tests.cpp`` go through the APB4 port of ``pys_lpm_top``. Counter values are compared with counts of the lookup results and completions that the harness has checked against the reference model.

.. list-table:: Top-level register tests
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``reg_reset_values``
     - Every register read from the first cycle after reset, during the sweep, against the header. STATUS after the sweep and once the allocator is idle.
   * - ``reg_free_after_reset``
     - Every BANK_FREE[n] and RESULT_FREE read back to back from the read that first finds SWEEP_DONE set until STATUS shows ALLOC_IDLE, once with no lookups and once with a lookup in every cycle. Each count must lie between its reset value and that value less the ready blocks (21 units or 42 entries), must equal the lower figure at rest, and every low-water mark must then equal its count.
   * - ``reg_access_types``
     - Ones and zeros written to every register with the expected ``pslverr_o`` and read-back, and byte strobes on IRQ_ENABLE and ERR_STATUS.
   * - ``reg_unmapped``
     - Every unmapped word and a misaligned address in every register, read and written, and that a refused write changes nothing.
   * - ``reg_counters``
     - Completions held back until the completion queue holds 8, the command queue 4 and the engine one more, with STATUS read against those levels. Then 700 random commands (malformed ones included) under lookups at 50 to 100 percent load, with wide reads of the lookup counters at random times compared exactly with the model's results, and finally every counter and VERSION against the model. CNT_UPD_STALL must be non-zero and must not move while the block is quiet.
   * - ``reg_wide_reads``
     - Wide reads, with gaps of up to 40 cycles between the halves, while a lookup enters in every cycle for 30,000 cycles.
   * - ``reg_interrupts``
     - The malformed error masked, enabled, recorded first and last, and cleared, with ``irq_o`` following, and no error from successful commands.
   * - ``memory_exhausted``
     - Memory filled until an insert is refused, then NO_MEMORY, the records with the refused tags, ``irq_o``, CNT_CMD_NO_MEMORY, the low-water marks and the clear. A replace, a delete, a delete of the same prefix and a malformed command follow on the full memory, and each of the six CNT_CMD_* counters must equal the completions of its status.
   * - ``reg_reset_traffic``
     - Four resets, each landing with lookups, commands, completions held back and APB4 transfers in flight and ``irq_o`` high, then a lookup, a command, completion ready and APB4 reads in the first cycle after reset, with the counters restarting from zero.
   * - ``reg_free_marks_updates``
     - 300 random inserts and deletes of both families, from an empty block, one at a time under lookups. Before each command, at rest, all 21 marks are rearmed and every count read. Once the block is at rest after it, each mark must lie at or below both counts and at or above their sum plus the ready blocks less the memory size.

The 48-bit carry is reached only in the unit testbench, because the top level cannot count 2^32 events in a test.
