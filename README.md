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
- `doc/design_review.rst`, `doc/verification_plan.rst`, `doc/implementation.rst`.

## Building and testing

The test command is:

```
make lint elab test formal
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, then the top-level tests of `dv/tests/test_list.txt` |
| `make formal` | SymbiYosys proofs of the FIFO, bus arbiter, reclamation queue, command intake and memory ports |
| `make model` | Murphi models with rumur (outside CI, needs the Debian package `rumur`) |
| `make synth` | ASAP7 synthesis and timing through the OpenROAD flow (outside CI, needs `FLOW_HOME`) |

Verilator 5.052, slang, Yosys with `read_slang` and g++ are needed. `.ci/run` checks for them and runs the test command.

## Measured results

Figures are filled in only from runs of the named make target.

## Known issues
