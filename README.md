# Paysandu-LPM

Paysandu-LPM is a longest-prefix-match route lookup block for IPv4 and IPv6 unicast forwarding, written in SystemVerilog for a single 400 MHz clock on ASAP7. It keeps one stride-8 multibit trie per table (4,096 VRFs in each family) in 20 node banks, walks it with a fixed pipeline of 20 stages, and returns one result per cycle at a fixed latency of 46 cycles. Route inserts and deletes arrive on an AXI4-Stream port and are applied by a hardware update engine with copy-on-write and a single-write commit, so lookups never wait and never see half of a change.

```
              lookup (valid, family, VRF, address, tag)
                 |
                 v
   +---------+  +------+  +--------+     +---------+  +--------+  +--------+
   | intake  |->| root |->| walk 0 |->...| walk 19 |->| finish |->| result |--> result
   +---------+  +------+  +--------+     +---------+  +--------+  +--------+   (next hop,
                   |          |               |                       |         length,
               root table  bank 0   ...    bank 19              result memory   status)
                   |          |               |                       |
                   +----------+-------+-------+-----------------------+
                                      | update access bus (idle cycles only)
                 +--------------------+---------------------+
                 |                    |                     |
           +-----------+        +-----------+        +-------------+
           |  update   |------->|   array   |        |  allocator  |
           |  engine   |------->|  copier   |        | buddy lists |
           +-----------+        +-----------+        | reclamation |
             ^       |                               +-------------+
   commands  |       | completions
   (AXI4-S) -+       +-> (AXI4-S)           APB4 register block (stub)
```

## Features

- One lookup accepted in every cycle with no backpressure, result exactly 46 cycles later for every key, family and table.
- 8,192 tables (IPv4 and IPv6, 4,096 VRFs each), /0 to /32 and /0 to /128 prefixes, 20-bit next-hop indices, hit, default or miss.
- Bitmap nodes (16 units), list nodes (4 units), 1-unit IPv4 leaves and 4-unit IPv6 leaves, per-quarter child arrays with popcount indexing, two child stages per node.
- Node memory of 20 banks of 32,768 64-bit units and a result memory of 393,216 entries, each behind a lookup port with priority and an update port granted in idle cycles.
- Update engine with walk, plan, copy-on-write build, write fence, commit spacing of one pipeline latency, deferred reclamation, and completions in command order with the table version.
- Buddy allocators per bank and for the result memory, with exact-size arrays, order-checked merges and a sweep after reset.

## Documents

- `doc/interface.rst`: ports, formats, statuses, timing, ordering and reset as seen at the boundary.
- `doc/specification.rst`: trie geometry, node formats, memory arithmetic, placement and unit interfaces, with a section per unit (`doc/lookup_pipeline.rst`, `doc/memories.rst`, `doc/allocator.rst`, `doc/update_engine.rst`, `doc/command_path.rst`).
- `doc/publication_model.rst`: the Murphi models of update publication.
- `doc/formal.rst`: the SymbiYosys proofs and their matching assertions.
- `doc/design_review.rst`, `doc/verification_plan.rst`, `doc/implementation.rst`.

## Building and testing

The test command is:

```
make lint elab test formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, then the top-level tests of `dv/tests/test_list.txt` |
| `make formal` | SymbiYosys proofs of the FIFO, bus arbiter, reclamation queue, command intake and memory ports |
| `make mutants` | the 30 drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test; listed survivors are in `dv/mutants/known_survivors.txt` |
| `make model` | Murphi models with rumur (outside CI, needs the Debian package `rumur`) |
| `make synth` | ASAP7 synthesis and timing through the OpenROAD flow (outside CI, needs `FLOW_HOME`) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, g++ and Python 3 are needed. `.ci/run` checks for them and runs the test command.

## Measured results

Each figure names the make target that measured it.

| Figure | Target | Measured | Target |
| --- | --- | --- | --- |
| Lookups accepted | `make test` (`measure_latency`) | 20,000 lookups in 20,000 cycles | one per cycle |
| Lookup latency, IPv4 and IPv6 | `make test` (`measure_latency`) | 46 cycles, minimum and maximum | identical, at most 48 |
| Update rate, 2,000 updates, lookups in about 72 percent of cycles | `make test` (`measure_updates`) | 137.0 cycles per update, 2.92 million per second | at least 1 million per second |
| Update engine alone, root table and result memory busy 74.4 percent | `make test` (engine unit test, `cost`) | 53.8 cycles per command on average, 98 at worst | |
| Worst setup slack at the slow corner, before placement, full design | `make synth` | -5,856 ps (update engine), -1,979 ps (result memory) | 0 ps or more |
| Same, update engine alone after its decode was rebuilt | `make -C syn synth DESIGN_NAME=pys_lpm_upd_engine` | +167 ps | 0 ps or more |
| Standard cells and macros | `make synth` | 624,707 cells, 75,898 um2, 856 macros | |

The update-rate run loads a random table of its own, not the BGP-like table of the requirement, so it is not yet the requirement's measurement. The density, capacity and placed-and-routed figures have not been measured.

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test or a weakness found by a probe or by reasoning.

- The register block is a stub: every APB4 access completes with PSLVERR and `irq_o` stays low. Status, counters and error reporting are not reachable by software yet.
- Synthesis of the full design at 400 MHz fails setup at the slow corner before placement by -1,979 ps from the update bus into the 192 result memory macros, where one gate drives every macro address pin. A register on the update side of the result memory is proposed and not built. The full design was synthesized once, before the update engine's decode was rebuilt, when the engine also failed by -5,856 ps. The engine alone now passes with +167 ps.
- The density target (16 bytes per prefix on a 16K BGP-like IPv4 table) is not measured, and no BGP-like table generator exists yet.
- The update-rate target is not measured under its own conditions (a loaded BGP-like table at 297.6 Mpps).
- Capacity runs (256K IPv4, the IPv6 profiles, 64K IPv6 /128 routes) are not built. The fill test held 18,885 IPv6 /48 pairs before no-memory, with banks 10 to 19 empty, because a copied array stays in its bank even when that bank is full and other legal banks are free.
- IPv6 internal nodes have no path compression. 32,768 /64 regions holding two /128 hosts each need a list node per level from 8 to 15, about 8 MiB against 3 MiB of banks those levels may use.
- Regions of two prefixes cost a 32-byte list and two results, 18.5 bytes per prefix, above the density target. A 2-unit list for up to four entries is not built.
- The update engine does not collapse a list with one prefix and no children back into a leaf, and does not shrink a bitmap node back into a list. Deleting every route still returns every block.
- Completion and freeing do not overlap the walk of the next command.
- The reserve is one block per memory. A delete that needs two large arrays in the same full memory can still get no-memory, and a delete that used the reserve does not restore it.
- An allocation can be refused while the tail of an earlier allocation is still on its way back to the free lists. The engine retries once after the allocator is idle, so only a second such refusal in the retry would complete a command with a false no-memory.
- Blocks unlinked by a commit reached the free lists only about 5,600 cycles after the commit in the `publication_freed_block` test, and the allocator once held 33,191 bank units while it returned the tail of a split block. The allocator does its background work one step at a time, so a command that needs that memory waits. The minimum hold of one pipeline latency is met.
- `pys_lpm_alloc_buddy.sv` holds about 940 lines of logic, above the house limit of about 600.
- Five drawn mutants survive their unit tests (`dv/mutants/known_survivors.txt`): four reset or default values that no test can observe and whose equivalence is not yet proved, and one in the allocator's testbench backdoor that the draw should have skipped.
- The reclamation queue proof is bounded to depth 64.
- The unit testbenches still take numbered seeds. Only the top-level tests use named seeds.
- Line and branch coverage is not collected.
- Placement and routing (`make pnr`) and the gate-level simulation of the netlist are not run.
