Command path
============

Route commands enter through the command intake (``pys_lpm_cmd_in``), which frames the AXI4-Stream beats, decodes each command into a ``cmd_t`` and queues it for the update engine. The engine answers every command with one ``cpl_t``, which the completion queue (``pys_lpm_cpl_out``) turns into a completion beat. Both queues are instances of the flop-based FIFO ``pys_lpm_fifo``. The APB4 port belongs to the register block, which has its own note.

The framing and the completion format seen at the ports are defined in the Commands and Completions sections of ``interface.rst``. This section covers what the units add to them.

Command intake
--------------

The intake accepts one beat per cycle. It keeps the header beat and the first prefix beat in registers, and on the beat with ``s_axis_cmd_tlast_i`` high it pushes one decoded command into a queue of four. A command is therefore visible at ``cmd_valid_o`` in the cycle after its TLAST beat was accepted. Pushing on TLAST alone means that a malformed command takes its place in the queue like any other, so the engine sees commands, and emits completions, in arrival order.

``s_axis_cmd_tready_o`` is high exactly when ``enable_i`` is high and the queue has room. The queue is checked on every beat, not only on TLAST beats, so a beat is never accepted that could not be completed. Note that the queue flags are registered and read as full in reset, so ``s_axis_cmd_tready_o`` stays low in the first cycle after ``rst_ni`` rises even when ``enable_i`` is already high. ``enable_i`` is the allocator's sweep-done flag, so in the block the port opens only after the sweep.

.. list-table:: Ports of ``pys_lpm_cmd_in``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``enable_i``
     - in
     - 1
     - Allocator sweep done. Beats are accepted only while it is high.
   * - ``s_axis_cmd_*``
     - 
     - 
     - Command stream, as in ``interface.rst``
   * - ``cmd_valid_o``
     - out
     - 1
     - A decoded command is at the head of the queue
   * - ``cmd_ready_i``
     - in
     - 1
     - The engine takes the command
   * - ``cmd_o``
     - out
     - ``cmd_t``
     - Decoded command
   * - ``level_o``
     - out
     - 3
     - Commands in the queue, 0 to 4

Framing
~~~~~~~

The framer has four states. Every accepted beat with TLAST high returns it to the header state and pushes a command.

.. list-table:: Framer states
   :header-rows: 1

   * - State
     - Beat expected
     - Beat with TLAST
     - Beat without TLAST
   * - ``FRAME_HEADER``
     - header
     - push malformed (one-beat command)
     - store header, go to ``FRAME_PREFIX_HI``
   * - ``FRAME_PREFIX_HI``
     - prefix bits [127:64]
     - IPv4: push the decoded command. IPv6: push malformed (early TLAST).
     - IPv4: go to ``FRAME_DISCARD``. IPv6: store the beat, go to ``FRAME_PREFIX_LO``.
   * - ``FRAME_PREFIX_LO``
     - prefix bits [63:0]
     - push the decoded command
     - go to ``FRAME_DISCARD``
   * - ``FRAME_DISCARD``
     - any
     - push malformed (missing TLAST)
     - stay

A command that is framed correctly is still malformed when its opcode or length is illegal. The header checks are made on the stored header when the last beat arrives.

Decoded command
~~~~~~~~~~~~~~~

.. list-table:: ``cmd_t`` fields
   :header-rows: 1

   * - Field
     - Well-formed command
     - Malformed command
   * - ``malformed``
     - 0
     - 1
   * - ``op``, ``family``, ``vrf``, ``len``, ``nh``, ``tag``
     - from the header
     - from the header, as received, even when illegal
   * - ``prefix``
     - the prefix with every bit at or beyond ``len`` cleared
     - zero

The IPv4 prefix is bits [63:32] of beat 1, placed in ``prefix[127:96]``, with the rest of the key zero. The reserved header bits are dropped. A one-beat command reports the fields of its only beat.

Completion queue
----------------

The completion queue holds eight completions. ``m_axis_cpl_tdata_o`` carries the ``cpl_t`` of the head entry with the reserved bits forced to zero, and ``m_axis_cpl_tlast_o`` is tied high. The reserved bits are not stored. A completion pushed in cycle t is presented from cycle t+1 and holds its valid and data until ``m_axis_cpl_tready_i`` takes it. When the queue is full, ``cpl_ready_o`` is low and the engine must hold its completion, which in turn stops it from taking commands.

.. list-table:: Ports of ``pys_lpm_cpl_out``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cpl_valid_i``
     - in
     - 1
     - The engine presents a completion
   * - ``cpl_ready_o``
     - out
     - 1
     - The queue takes it
   * - ``cpl_i``
     - in
     - ``cpl_t``
     - Completion, reserved bits zero
   * - ``m_axis_cpl_*``
     - 
     - 
     - Completion stream, as in ``interface.rst``
   * - ``level_o``
     - out
     - 4
     - Completions in the queue, 0 to 8

FIFO
----

``pys_lpm_fifo`` is a flop-based FIFO of ``Depth`` entries of ``Width`` bits, with ``Depth`` a power of two of at least 2. Users pass packed structs as bit vectors. The entries are not reset. The read and write pointers, the level and the push ready are.

.. list-table:: FIFO behaviour
   :header-rows: 1

   * - Signal
     - Behaviour
   * - ``push_ready_o``
     - Registered, high when ``level_o`` is below ``Depth``. Low in reset and in the first cycle after it.
   * - ``pop_valid_o``
     - High when the level is above zero
   * - ``pop_data_o``
     - The oldest entry, held until popped
   * - ``level_o``
     - Entries held, updated at each clock edge

A push into a full FIFO is never taken, even when a pop happens in the same cycle, because the ready is registered. There is no bypass, so an entry pushed in cycle t can be popped from cycle t+1.

Reset
-----

In reset the framer returns to ``FRAME_HEADER`` and both queues empty, so a command in transfer and every queued command or completion are lost. ``s_axis_cmd_tready_o``, ``cmd_valid_o``, ``cpl_ready_o`` and ``m_axis_cpl_tvalid_o`` are low while ``rst_ni`` is low, whatever the inputs. The data outputs and ``m_axis_cpl_tlast_o`` are not forced and carry meaning only with their valid. A beat presented in the first cycle after reset is held by the AXI4-Stream rules and taken from the second cycle on, once ``enable_i`` is high.

Assertions
----------

The units check the handshake rules they rely on. The AXI4-Stream rules on the command input (valid, data and last held until taken) are written as assumptions, so that a formal run can use them and a simulation reports the testbench that breaks them.

- The command queue output and the completion beat hold valid and data until taken.
- A well-formed command at the queue output has a legal opcode and length and no host bits set, and a malformed one has a zero prefix.
- Every completion pushed has a defined status and zero reserved bits.
- The FIFO never pushes when full or pops when empty, its level stays within ``Depth`` and its pointers agree with the level.

Verification
------------

The unit testbench in ``dv/unit/cmd`` drives the intake and the completion queue together from a C++ harness and runs with assertions on, from random initial state. Expected commands come from a C++ decoder written from the Commands section of ``interface.rst``, fed with the beats that the design accepted. The generator also labels every command it builds as well-formed or malformed, and the decoder must agree.

Each seed runs 200,000 cycles of random traffic with these properties:

- well-formed IPv4 and IPv6 commands with random host bits and lengths weighted to 0, the maximum, one less than the maximum and byte boundaries;
- every malformed kind (bad opcode, IPv4 length 33 or more, IPv6 length 129 or more, early TLAST, missing TLAST followed by zero to four junk beats and a TLAST beat, and a one-beat command);
- random gaps in ``s_axis_cmd_tvalid_i`` and in the engine's completions, and random ``cmd_ready_i`` and ``m_axis_cpl_tready_i`` that fill both queues;
- a reset every 2,000 to 10,000 cycles, with a fresh command and completion in the first cycle after it and ``enable_i`` rising after zero to 64 cycles;
- ``enable_i`` driven at random while in reset.

The testbench checks every decoded command and completion, the exact value of ``s_axis_cmd_tready_o``, ``cpl_ready_o``, both levels and both valids in every cycle and all outputs in reset. A run fails when a coverage counter (each command kind, each full queue, backpressure on both sides, a reset in mid-command, a command after reset, a cycle waiting for ``enable_i``) stays at zero. ``make run`` in that directory builds the model and runs eight seeds.
