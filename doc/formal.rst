Formal proofs
=============

We prove the queueing and handshake rules of six units with SymbiYosys, at small sizes, on top of the unit tests. Each unit is instantiated in a wrapper (``formal/pys_lpm_<unit>_props.sv``) that holds the properties as immediate assertions in clocked blocks, together with a small reference model of the unit's level and a scoreboard where ordering matters. The RTL is read unchanged with ``read_slang``, and ``SYNTHESIS`` is defined so that its own concurrent assertions drop out, because Yosys cannot check implications.

``make formal`` runs every proof through ``make -C formal run`` and prints one line per proof with its result, scope and run time. A proof counts as passed only on PASS, so a failed, undecided, timed out or erroring proof fails the target.

Method
------

Every wrapper starts the unit in reset for one cycle and keeps reset released after that. The inputs are otherwise free, and no handshake rule is assumed on them, so the properties hold for any driver, including one that drops valid or changes data while it waits. The one exception is the release bound of the reclamation queue, which needs its output to be ready in every cycle from a freely chosen cycle on.

Ordering and loss are checked with one tracked element. A free input picks one accepted element at an arbitrary time, the wrapper stores it and counts the elements ahead of it, and when that count reaches zero the next element to leave must equal the stored one. The other elements carry free data, so a lost, duplicated or reordered element leads to a mismatch for some choice of the tracked one. Only the first pick after reset is tracked, which is enough because the pick time is free.

Unbounded proofs use ``abc pdr``, or k-induction with ``smtbmc yices`` where the state is too wide for PDR. The reclamation queue needs a search past its 47-cycle holding time, and PDR did not converge on it within two minutes, so it is bounded with ``abc bmc3``.

Results
-------

The figures below were produced by ``make formal`` on a machine busy with other runs. The arbiter, node bank and root table rows come from a later run of those three entries alone (``make -C formal run PROOFS=...``), after the shared bus row changed their ports. A bounded proof states the number of cycles searched from reset.

.. list-table::
   :header-rows: 1
   :widths: 18 32 14 24 12

   * - Unit
     - Size
     - Engine
     - Result
     - Time
   * - ``pys_lpm_fifo``
     - ``Width`` 8, ``Depth`` 8
     - abc pdr
     - Proved, unbounded
     - 25 s
   * - ``pys_lpm_upd_arb``
     - Two banks (four memories), data narrowed
     - abc pdr
     - Proved, unbounded
     - 90 s
   * - ``pys_lpm_reclaim``
     - ``Depth`` 2, payload narrowed
     - abc bmc3
     - Passed, bounded to 64 cycles
     - 34 s
   * - ``pys_lpm_cmd_in``
     - ``QueueDepth`` 4
     - abc pdr
     - Proved, unbounded
     - 33 s
   * - ``pys_lpm_node_bank``
     - Full ports, RAM model of 4 rows
     - smtbmc yices, k-induction
     - Proved, unbounded
     - 86 s
   * - ``pys_lpm_root_table``
     - Full ports and valid flops, RAM model of 4 rows
     - smtbmc yices, k-induction
     - Proved, unbounded
     - 51 s

The proofs of the FIFO, the reclamation queue, the command intake and the node bank were also run against a copy of their unit with one planted fault (for example a read pointer that jumps, a holding time one cycle short, or a wrong row in one column), and each fault was reported as a failed assertion. The arbiter proof was run against three planted faults on copies of the shared bus row: the row passing from an owner that the one-memory rule holds back (caught by ``owner_only_a``), a round-robin pointer that stays on the source it granted (``alloc_served_a``) and an inverted one-memory rule for the engine (``eng_one_memory_a``). The root table proof has not been run against a planted fault since its unit was rebuilt.

Properties
----------

The concurrent SVA column names the ``PYS_ASSERT`` in the unit that checks the same rule in Verilator.

The helper logic of these assertions is placed under ``ifndef SYNTHESIS`` and is reset with the unit. The level rules compare the level with 32-bit counts of pushes and pops since reset. The ordering rules track one element at a time by its push count, and the next element is tracked from the first push in or after the cycle in which the previous one leaves, so a long test checks many elements and not only the first. The memory port rules read the ports of the RAM wrapper through its instance, as the formal wrappers do.

The reclamation queue checks sort each free by its deferred flag at the ports. The immediate slot is modelled by a flag and a copy of the held free, and deferred frees are tracked like FIFO elements. Simulation cannot know that the output will stay ready, so the release bound counts the cycles of a held free from the later of its push and the start of the current run of cycles with ``out_ready_i`` high, and is checked only while that run lasts. The bound is 47 cycles plus two per queue entry at the instance's own ``Depth`` (111 cycles at 32 entries).

.. list-table::
   :header-rows: 1
   :widths: 26 48 26

   * - Assertion
     - Rule
     - Concurrent SVA
   * - ``fifo.level_matches_a``
     - ``level_o`` equals pushes minus pops since reset
     - ``level_matches_a``
   * - ``fifo.level_in_range_a``
     - ``level_o`` never exceeds ``Depth``
     - ``level_in_range_a``
   * - ``fifo.no_push_when_full_a``
     - ``push_ready_o`` is low when full
     - ``no_push_when_full_a``
   * - ``fifo.no_pop_when_empty_a``
     - ``pop_valid_o`` is low when empty
     - ``no_pop_when_empty_a``
   * - ``fifo.tracked_in_order_a``
     - Every element pushed leaves exactly once, in order, with its data
     - ``tracked_in_order_a``
   * - ``upd_arb.offer_taken_a``, ``offer_target_a``
     - Every grant is taken, and it goes to the memory that its request is aimed at
     - ``offer_taken_a``, ``bus_routed_a``
   * - ``upd_arb.eng_routed_a``, ``copy_routed_a``, ``link_routed_a``
     - A grant carries the request of the granted master, on the bus row with its tag or on the link path
     - ``bus_owner_a``, ``link_routed_a``, ``link_repeat_a``
   * - ``upd_arb.one_bus_take_a``, ``owner_only_a``
     - The engine and the copier are never both taken in one cycle, and only the row owner is taken
     - ``one_bus_take_a``, ``owner_only_a``
   * - ``upd_arb.eng_one_memory_a``, ``copy_one_memory_a``
     - The engine and the copier have requests outstanding in one memory at most
     - ``eng_one_memory_a``, ``copy_one_memory_a``
   * - ``upd_arb.eng_answer_a``, ``copy_answer_a``, ``eng_answer_data_a``, ``copy_answer_data_a``
     - The engine and the copier get an answer exactly when their memory answers, with that memory's data
     - ``eng_answer_target_a``, ``copy_answer_target_a``, ``eng_answer_pending_a``, ``copy_answer_pending_a``
   * - ``upd_arb.eng_ready_rule_a``, ``copy_ready_rule_a``, ``alloc_ready_rule_a``
     - A master's ready is set only with its valid, outside reset and the cycle after it
     - ``closed_after_reset_a``, ``one_grant_a``
   * - ``upd_arb.alloc_answer_a``, ``alloc_answer_data_a``
     - An allocator answer from memory m goes to allocator port m with the data of memory m
     - ``alloc_answer_routed_a``
   * - ``upd_arb.alloc_served_a``
     - A waiting allocator port is taken within three ready cycles of its memory
     - ``alloc_served_a``
   * - ``upd_arb.owner_served_a``
     - The row owner is taken within two ready cycles of its memory in which the one-memory rule lets it go
     - ``owner_served_a``
   * - ``upd_arb.row_turn_a``
     - A waiting engine or copier sees the other one taken at most once before it is taken
     - ``row_turn_a``
   * - ``reclaim.tracked_same_a``
     - Every free leaves exactly once, deferred frees in order, with their data
     - ``tracked_same_a``, ``slot_same_a``, ``deferred_held_a``
   * - ``reclaim.deferred_ripe_a``
     - A deferred free leaves no earlier than 47 cycles after it was taken
     - ``deferred_ripe_a``
   * - ``reclaim.level_range_a``
     - The queue holds at most ``Depth`` deferred frees
     - ``level_range_a``
   * - ``reclaim.ready_when_full_a``
     - ``free_ready_o`` is low for a deferred free when the queue is full
     - ``no_overflow_a``
   * - ``reclaim.ready_when_slot_full_a``
     - ``free_ready_o`` is low for an immediate free when the slot is full
     - ``ready_when_slot_full_a``
   * - ``reclaim.empty_a``
     - ``empty_o`` is set exactly when no free is held
     - ``empty_a``
   * - ``reclaim.released_in_time_a``
     - Once the output is ready in every cycle, a free leaves within 51 cycles of its push or of that point, whichever is later (47 plus two per queue entry)
     - ``released_in_time_a``
   * - ``cmd_in.tready_needs_enable_a``
     - ``s_axis_cmd_tready_o`` is low while ``enable_i`` is low
     - ``tready_needs_enable_a``
   * - ``cmd_in.one_record_per_last_a``
     - ``level_o`` equals TLAST beats taken minus records popped
     - ``one_record_per_last_a``
   * - ``cmd_in.tracked_in_order_a``
     - The records leave in TLAST order, each with the header fields of its first beat
     - ``tracked_in_order_a``
   * - ``node_bank.ready_rule_a``, ``root_table.ready_rule_a``
     - ``up_ready_o`` is set exactly when the update register is empty or the lookup side leaves the memory free in that cycle
     - ``ready_rule_a`` in both units
   * - ``node_bank.stall_rule_a``, ``root_table.stall_rule_a``
     - ``up_stall_o`` is set exactly when a held request meets a lookup in that cycle
     - ``stall_rule_a`` in both units and in the result memory
   * - ``node_bank.perform_columns_a``, ``root_table.perform_entry_a``
     - A held request is performed in the first cycle without a lookup, on exactly its enabled columns, or its entry, with its row and data
     - ``perform_columns_a``, ``held_has_column_a``, ``write_mask_a`` in the node bank, ``held_kind_a`` in the root table
   * - ``node_bank.lookup_reads_a``, ``root_table.lookup_reads_a``
     - A lookup reads every column, or the entry, at its own row without writing
     - ``lookup_reads_a`` in both units
   * - ``node_bank.idle_column_a``, ``root_table.idle_entry_a``
     - No RAM is enabled without a lookup or a held request
     - ``idle_column_a``, ``idle_entry_a``
   * - ``node_bank.answer_a``, ``answer_fields_a`` and the same in the root table
     - The answer comes exactly one cycle after the request is performed, with its tag and write flag
     - ``response_after_perform_a``, ``response_only_a`` in both units
   * - ``root_table.write_sets_valid_a``
     - The valid flop of a written entry is set in the next cycle
     - ``write_sets_valid_a``

The wrappers also hold helper assertions (``tracked_inside_a``, ``tracked_slot_a``) that keep the tracked element inside the queue. They carry no design rule and need no SVA.

Reductions
----------

We reduced some widths and sizes to keep each proof within two minutes:

- The arbiter proof takes write and read data free in their low 2 bits and zero above, and sets ``NumBanks`` to 2, so it has four memories. Every bit of the bus row passes through the same two-way multiplexer and every bit of a link word is a plain wire, so two bits stand for all of them. The two banks have their own pointers, grants and link paths, which is what a cross-memory fault needs, and the 20 banks of the design differ from them only in count. The allocator's link words are repeated across the row as the allocator writes them.
- The reclamation queue proof runs at ``Depth`` 2, with only the low 2 address bits and the deferred flag free. ``LookupLatency`` stays at 46, because it comes from the package.
- The memory wrappers are built over ``formal/pys_lpm_ram_sp_model.sv``, which replaces ``pys_lpm_ram_sp`` with a RAM of four rows aliased on the low address bits. The properties read the RAM ports of the wrapper directly, so the array contents do not matter.

Equivalence of surviving mutants
--------------------------------

A drawn mutant that no unit test can kill is proved equivalent to the original design with eqy, or stays a listed survivor. Each proof is a file ``formal/eqy/<id>_<name>.eqy``. ``make -C formal equiv`` runs every proof, and ``EQUIV=<file stem>`` selects one. ``formal/eqy/prove.sh`` copies the RTL twice, applies the mutant's row of ``dv/mutants/mutants.tsv`` to the gate copy with ``dv/mutants/apply.py`` and runs eqy. As with the proofs above, only PASS passes. ``dv/mutants/run.sh`` runs the proof of a surviving mutant by itself, as described in the verification plan.

The drawn survivors change reset values, and eqy starts every register that it does not match from any value. So both designs are first simulated for one clock with reset asserted (``sim -rstlen 2 -n 1 -w``), which stores every reset value as an init value. The reset input stays free after that, so a reset at any later time is covered as well. Registers without a reset keep no init value and are unknown, and eqy accepts any gate value where the original one is unknown.

We match only the top-level ports and the registers (names ending in ``_q``), so every matched register is a cut point and most partitions are a register and the logic in front of it. The mutated register stays unmatched together with the control registers that gate its reads, so that one partition holds all of them. The partitions are tried with k-induction (``smtbmc yices``, depth 2) first and with ``abc pdr`` when induction is undecided. PDR proves the partitions that hold the mutated register, which needs an invariant such as this one: the two tail lengths differ only while the copier is idle and has not taken a copy since reset.

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 14 14

   * - Mutant
     - Register and scope
     - Unmatched registers
     - Result
     - Time
   * - M05
     - ``tail_len_q`` of ``pys_lpm_copy``
     - ``tail_len_q``, ``state_q``, ``phase_q``
     - Proved
     - 668 s
   * - M06
     - ``captured_len_q`` of ``pys_lpm_copy``
     - ``captured_len_q``, ``captured_valid_q``
     - Proved
     - 640 s
   * - M34
     - ``valid2_q`` of ``pys_lpm_alloc_place``, inside ``pys_lpm_alloc_front`` with the head-bit store of one memory
     - the four valid flops from ``valid2_q``, the front-end state, the sweep row and flag
     - Not finished
     - Stopped after 11 min
   * - M21
     - ``cpl_done_q`` of ``pys_lpm_upd_control``, inside ``pys_lpm_upd_engine``
     - the whole flattened engine
     - Not finished
     - Stopped at 26,988 partitions, those of the command state failing induction

The times are those of the proof step of ``dv/mutants/run.sh``, with eqy running one job, on a machine busy with other runs.

Since the bank choice was rewritten for the placement counts, M34 is killed by the allocator unit test in ``make mutants``, so its proof no longer runs there. The rest of this paragraph and the next describe the proof on the earlier bank choice. M34 is not equivalent in ``pys_lpm_alloc_place`` alone, because the mutated flop makes one result in the third cycle after reset. The front end ignores it unless it has taken a request, and it takes one only after ``sweep_done_i``, which the allocator raises when every memory's sequencer has swept its 2,048 head-bit rows. The wrapper ``formal/eqy/pys_lpm_alloc_front_equiv.sv`` therefore drives ``sweep_done_i`` from one real ``pys_lpm_alloc_head_bits`` and a free input standing for the other sequencers, and the RAM of the head bits is the four-row model of the proofs above. The wrapper reports ``alloc_ready_o`` one cycle late, because the front end reads its own ready output and a matched output port would become a cut point that frees the request handshake.

The M34 proof is not finished. Of its 249 partitions, 98 were proved by induction and one by PDR before we stopped it. The other 150 were waiting for PDR, and the partitions that hold the front-end state took about five minutes each. We also expect the data registers of the placement pipeline to fail as matched registers, because the phantom result loads them after a reset in mid-operation while the original keeps their old values. Those registers would have to stay unmatched as well, which makes the partitions larger. M34 therefore stays a listed survivor.

The method does catch a reset value that matters. In an early run of M34 the valid flop was matched by mistake, and the partition of that flop failed in its base case.

Not proved
----------

- The reclamation queue is bounded to 64 cycles. The release bound is therefore checked only for a free taken in about the first 10 cycles after reset, and the timer never wraps in the search. An unbounded proof needs an invariant that ties each stamp to the free-running timer, which PDR did not find within two minutes.
- Reset is applied only at the start. Reset under traffic is left to the unit tests.
- The command intake proof checks the header fields of each record and not the decoded prefix, the malformed flag or the length checks, which the unit tests compare against the model.
- The memory wrappers are not checked for read data, and the result memory has no proof. Its update port is checked by its concurrent assertions in the copier unit testbench and the top-level tests.
- The allocator's range queue and sequencers have no proof. They are checked by the allocator unit testbench.
- The handshake assumptions of ``pys_lpm_cmd_in`` are not used, because no property needs them.
- The equivalence proofs cover one mutant each. The unfinished proof of M34 relies on the allocator raising ``sweep_done_i`` only after every sequencer's sweep, which is read from ``pys_lpm_alloc`` and ``pys_lpm_alloc_seq`` and not proved. The flag of M21 is read only in the finish state, and every path into that state clears it, so no test can tell the mutant apart. Its proof over the flattened engine was stopped and is not in ``formal/eqy``.
