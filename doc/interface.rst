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
     - Asynchronous reset, active low, released synchronously by the system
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

The register block behind the APB4 port is not built yet. Until it is, every APB4 access completes in its access phase with ``pready_o`` high, ``pslverr_o`` high and ``prdata_o`` zero, and ``irq_o`` stays low.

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
     - an insert that did not fit, nothing changed
   * - 5
     - malformed
     - see Commands, nothing changed

Inserted, replaced and deleted each commit one new table version. Not-found, no-memory and malformed commit nothing and report the current version.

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

Reset
-----

While ``rst_ni`` is low the block drops every lookup in flight, ``res_valid_o``, ``m_axis_cpl_tvalid_o``, ``s_axis_cmd_tready_o`` and ``irq_o`` are low, and ``table_version_o`` is zero. Reset empties every table, the command and completion queues and all memory management state. A command that was partly transferred or in progress is lost and gets no completion.

From the first cycle after ``rst_ni`` rises, lookups are accepted and return miss until routes are loaded. ``s_axis_cmd_tready_o`` stays low while the block clears its memory management state, which takes at most 4,096 cycles, and then rises. The contents of the memories before reset do not matter.

Capacity
--------

Node memory is 20 banks of 32,768 units of 64 bits, and the result memory holds 393,216 next hops. How many routes fit depends on how they cluster, as the specification explains. An insert that does not fit completes with no-memory and changes nothing.
