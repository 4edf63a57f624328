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
                                      | update bus row and link paths, a grant per memory (idle cycles only)
                 +--------------------+---------------------+
                 |                    |                     |
           +-----------+        +-----------+        +-------------+
           |  update   |------->|   array   |        |  allocator  |
           |  engine   |------->|  copier   |        | buddy lists |
           +-----------+        +-----------+        | reclamation |
             ^       |                               +-------------+
   commands  |       | completions
   (AXI4-S) -+       +-> (AXI4-S)           APB4 register block (status,
                                             counters, errors, interrupt)
```

## Features

- One lookup accepted in every cycle with no backpressure, result exactly 46 cycles later for every key, family and table.
- 8,192 tables (IPv4 and IPv6, 4,096 VRFs each), /0 to /32 and /0 to /128 prefixes, 20-bit next-hop indices, hit, default or miss.
- Bitmap nodes (16 units), list nodes (4 units), 1-unit IPv4 leaves and 4-unit IPv6 leaves, per-quarter child arrays with popcount indexing, two child stages per node.
- Node memory of 20 banks of 32,768 64-bit units and a result memory of 393,216 entries, each behind a lookup port with priority and a registered update port that performs a held request in the next cycle the lookups leave free.
- One update bus row shared by the engine and the copier, a narrow link path per allocator sequencer and a grant per memory, so allocator accesses to different memories proceed in the same cycle as each other and as one engine or copier access.
- Update engine with walk, plan, copy-on-write build, write fence, a commit counted from the answer of its anchor write, commit spacing of one pipeline latency, deferred reclamation, and completions in command order with the table version.
- Deletes collapse a list left with a single route, and the chain of single-entry lists above it, into one leaf, and rebuild a bitmap node left with 12 entries or fewer as a list. Growing and shrinking thresholds leave a gap, so one route inserted and deleted at the boundary never rebuilds a node.
- Placement by group windows. IPv4 first arrays prefer the bank four stages after their node, IPv6 first internal arrays go one or two stages after it, and a bank admits a block only while its usable headroom (free units in blocks of order 6 or more, less the reserve and the reservations of its IPv6 groups) covers it. The allocator keeps the usable count and the reservations per bank and ranks the banks in its five-cycle choice.
- A copied array that its bank refuses or does not admit on an insert moves with its whole group to another bank of its window, with one commit for the new stage and every new base, and tries every other bank of the window before no-memory. A split can move both groups of its node in one command. This covers new leaf children, splits, the removal copy of a split, the parent's arrays in a list-to-bitmap conversion and the new bitmap node's leaf array. A restart after a refusal in the new bank is led by the refused group, so the other group chooses its bank afterwards. The copier reads the source bank and writes the destination bank.
- A delete whose array had to be cut from the reserve block of a full memory copies it back into the old array after the commit and frees the reserve block again before the next command, so the reserve is whole for the next large delete.
- A buddy allocator sequencer per bank and for the result memory, each with its own free lists, range queue, ready blocks and head-bit RAM, exact-size arrays, order-checked merges, a sweep after reset and a no-memory answer given only after every pending tail and free of the memory has reached its lists.
- The allocator reports frees outside a memory, second frees that it can see and frees that would take a bank's reserved count below zero, and the engine reports corrupt nodes met by a walk and answers it never asked for, each to its own ERR_STATUS bit. A command that the engine abandons for such an error completes with its own status, internal error.
- APB4 register block with status, free units and low-water marks per memory, the table version, 48-bit counters of lookups and commands read atomically, sticky errors with the first and last failing command tag, an interrupt with its mask, a count of the cycles in which lookups keep a held update request waiting (CNT_UPD_STALL), and a C header generated from the same register table as the RTL package, with the command opcodes and completion statuses (`sw/pys_lpm_regs.h`, by `sw/gen_regs.py`).

## Documents

- `doc/interface.rst`: ports, formats, statuses, timing, ordering, the register map and reset as seen at the boundary.
- `doc/specification.rst`: trie geometry, node formats, memory arithmetic, placement and unit interfaces, with a section per unit (`doc/lookup_pipeline.rst`, `doc/memories.rst`, `doc/allocator.rst`, `doc/update_engine.rst`, `doc/command_path.rst`, `doc/registers.rst`).
- `doc/publication_model.rst`: the Murphi models of update publication.
- `doc/formal.rst`: the SymbiYosys proofs and their matching assertions.
- `doc/route_tables.rst`: the generated route tables used for density, update-rate and capacity runs.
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
| `make test` | unit testbenches and the top-level tests of `dv/tests/test_list.txt`, side by side under `make -j`. A test with plusargs after its seed name runs at a reduced size |
| `make test-long` | the full sizes of the reduced tests, from `dv/tests/long_list.txt`, and the engine's full-size churn (outside CI, run for a release) |
| `make formal` | SymbiYosys proofs of the FIFO, update arbiter, reclamation queue, command intake, node bank and root table |
| `make mutants` | the drawn one-line RTL faults of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test, or against the seed or test of that unit named in its row; a survivor with an eqy proof in `formal/eqy` passes only if the proof does, and listed survivors are in `dv/mutants/known_survivors.txt` |
| `make capacity` | the long loads of `dv/tests/capacity_list.txt` (outside CI, several hours) |
| `make placement` | the placement model: every capacity load and the cases of the placement review replayed through the specified placement rule with skip nodes and 2-unit lists and in the earlier formats, the IPv6 loads and review cases through the skip rows it replaced, and the loads through the rule it replaces, on a model of the banks (outside CI, about 50 seconds, fails when a required load is not placed in full) |
| `make model` | Murphi models with rumur (outside CI, needs the Debian package `rumur`) |
| `make synth` | ASAP7 synthesis and timing through the OpenROAD flow (outside CI, needs `FLOW_HOME`, about 1 to 2 hours and 6 to 16 GB) |
| `make pnr` | every unit of `syn/layouts.txt` through the OpenROAD flow to a routed layout on its own (a unit past 40,000 cells without the children that have rows of their own, the update arbiter at a reduced size of four banks), each checked for unrouted nets, detailed-router violations and setup and hold slack at both corners, then `gate-reset` and `gate-test` on the netlist of `make synth` (outside CI, after `make synth`, needs `FLOW_HOME`, many hours, fails today, see known issues). `make -C syn pnr-<layout>` runs one row |
| `make -C syn gate-reset` | the synthesized netlist in Icarus with the platform's cell models from unknown values, control outputs through reset (outside CI, after `make synth`) |
| `make -C syn gate-test`, `make -C syn gate-rtl` | a top-level test with vectors and expected values from the reference model, on the netlist in Verilator with every cell replaced by its Liberty function, and the same test on the RTL (outside CI, after `make synth`) |
| `make coverage` | line and branch coverage of the unit testbenches and the top-level list with Verilator, summed per RTL file (outside CI) |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++, ccache and Python 3 are needed. `.ci/run` checks for them and runs the test command as `make -j$(nproc)`, in which every model compile, unit testbench, top-level test, proof and mutant takes a job slot of the one make. Run alone, a model build uses `JOBS` compile jobs (2 by default) and the top-level list `TEST_JOBS` runs (2 by default).

## Measured results

Each figure names the make target that measured it.

| Figure | Target | Measured | Target |
| --- | --- | --- | --- |
| Lookups accepted | `make test` (`measure_latency`) | 20,000 lookups in 20,000 cycles | one per cycle |
| Lookup latency, IPv4 and IPv6 | `make test` (`measure_latency`) | 46 cycles, minimum and maximum | identical, at most 48 |
| Update rate, 2,000 single-prefix updates into the loaded BGP-like 16K table, lookups in 74.4 percent of cycles, clock stopped when the allocator is quiet | `make test` (`measure_updates`) | 86.1 cycles per update, 4.65 million per second | at least 1 million per second |
| Move of a bitmap node's internal group of 32 level-2 bitmap nodes out of a full bank, one insert from its last beat taken to its completion, lookups in 74.4 percent of cycles | `make test` (`move_bitmap_group`, `+routes=32`) | 509 cycles | |
| Same, 256 level-2 bitmap nodes | `make test-long` (`move_bitmap_group`) | 2,424 cycles | |
| Reclamation lag at 74.4 percent lookup load, 2,529 unlinked blocks | `make test` (`reclaim_lag`) | at most 390 cycles | 6,500 cycles, the allocator specification's bound |
| Density, BGP-like 16K IPv4 table (`bgp-ipv4-16k`), every allocated block | `make test` (`density_bgp`) | 11.09 bytes per prefix | at most 16 |
| Density, evenly spread IPv4 table, for information | `make test` (`density_even`, 4,096 routes), `make test-long` (16,384 routes) | 13.06 bytes per prefix at 4,096 routes, 13.19 at 16,384 on the placement rule this design replaced | |
| Update engine alone, root table and result memory busy 74.4 percent | `make test` (engine unit test, `cost`) | 64.3 cycles per command on average, 113 at worst | |
| Churned against fresh table, `bgp-ipv4-16k` after 10,000 inserts and deletes that end on the same routes | `make capacity` (`churn_fresh_ipv4_full`) | 17,841 node units churned, 17,565 fresh, with 23 bitmap nodes of 13 to 16 entries, so 276 units over, exactly the bound | at most 12 units per such node, the update engine specification's bound |
| Same, the table placed below 2001:db8::/32 | `make capacity` (`churn_fresh_ipv6_full`) | 25,420 node units churned, 25,108 fresh, 26 such nodes, 312 units over | same bound |
| Capacity, 256K BGP-like IPv4 routes, placement model only | `make placement` | every route placed, fullest bank 70 percent, 321 internal group moves | 262,144 routes |
| Capacity, 256K BGP-like IPv4 routes | `make capacity` (`capacity_ipv4`) | first no-memory at route 169,996, in the result memory, 180,304 routes held at 1,001 refusals (42,124 on the placement rule before) | 262,144 routes |
| Capacity, 256K BGP-like IPv4 routes as 4,096 VRFs of 64 | `make capacity` (`capacity_vrfs`) | first no-memory at route 163,096 (stopped at 196,608 routes offered, 107 refused) | 262,144 routes |
| Capacity, 131,072 IPv4 and 32,768 IPv6 routes over 1,024 VRFs, lookups in 74.4 percent of cycles checked throughout | `make capacity` (`capacity_mixed`) | first no-memory at route 106,187, 148,919 routes held at 1,000 refusals, 8,811,902 lookups checked | 163,840 routes |
| Capacity, 131,072 /24s after small tables in banks 0 to 15 | `make capacity` (`capacity_early_bank`) | all 131,072 routes, none refused | 131,072 routes |
| Capacity, `bgp-ipv4-16k` into a second VRF after 10,000 churn commands in a first | `make capacity` (`capacity_second_vrf`) | all 16,384 routes, none refused | 16,384 routes |
| Capacity, 8,192 IPv6 /56s with eight /64s each | `make capacity` (`capacity_customers`) | all 65,536 routes, 7.15 bytes per route | 65,536 routes |
| Capacity, 64K IPv6 /48s eight to a /41 | `make capacity` (`capacity_aggregates`) | all 65,536 routes, 7.08 bytes per route | 65,536 routes |
| Capacity, 64K random IPv6 /128s | `make capacity` (`capacity_hosts`) | first no-memory at route 30,258, 32,738 routes held at 1,003 refusals (18,023 on the placement rule before) | 65,536 routes |
| CI run time, clean clone, empty HOME | `.ci/run` | 23.5 minutes on eight cores, 95 minutes on two cores (`taskset -c 0,1`) on the design before the reported free counts | 30 minutes on eight cores, well under 120 on two |
| Worst setup slack at the slow corner on data pins, before placement, full design (run 4) | `make synth` | +122.4 ps after resizing, no failing endpoint | 0 ps or more |
| Standard cells and macros, same design | `make synth` | 1,015,088 cells, 124,919.1 um2 of standard cells, 863 macros | |
| Worst setup slack of the update engine alone, conversion counts registered | `make -C syn synth DESIGN_NAME=pys_lpm_upd_engine` | +159.4 ps | 0 ps or more |
| Update arbiter alone, shared bus row | `make -C syn synth DESIGN_NAME=pys_lpm_upd_arb` | 57,302 cells, 5,666.0 um2 (106,373 with a request path per memory, 197,451 in run 3), timing not reported | |
| Netlist of run 4, top-level test against the reference model | `make -C syn gate-test` | passes, 11 completions and 17 results in 2,868 cycles | passes |
| Netlist of run 4 from unknown values | `make -C syn gate-reset` | passes, every control output known | passes |
| Layouts of `syn/layouts.txt` that pass on the design and settings as they stand, each with every net routed, no router violation and no negative setup or hold slack at WC and BC | `make -C syn pnr-<layout>`, row by row | 21 of 37 | 37 of 37 (`make pnr`) |

Every `make capacity` figure above was measured on the placement rule of the specification as built before the restart led by the refused group and the conversion moves at the parent's list array and the new node's leaf array, with the IPv6 leaf gap of 2 and without skip nodes. `make placement` replays the capacity profiles on modelled banks with no lookups, deletes or reclamation lag, and places every required profile in full under the rule of the specification, which adds the IPv6 leaf gap of 5 under a bitmap node, not built, and skip nodes and 2-unit lists, not built. Run 4 of the synthesis is of the design as it stands, and area by unit is in the implementation notes. Runs 1 to 3, of earlier designs, gave +189.4, +209.1 and +204.3 ps. The update-rate run also reports that up to 1,404 bank units and 65,386 result entries were held at once by the reclamation queue, returning tails and ready blocks. Its reclamation lag has a median of 486 cycles, but one block was seen free only after 19,004 cycles, an upper bound because a block parked in a ready block is seen only when it is used. The layout figures of each unit are in the implementation notes (Layout results).

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing test or a weakness found by a probe or by reasoning. Failing top-level tests are also in `dv/tests/known_failures.txt` and do not fail CI.

- The allocator catches a second free only when a free block starts at the freed block or its buddy heads a larger free block. The check before each push adds three cycles to every free.
- No internal error can be provoked through the ports, so the ENGINE and ALLOC sources and the internal-error completion status are tested only by the allocator, engine and register unit tests.
- The block does not yet hold 256K IPv4 or 64K IPv6 routes through the update path. On the placement rule as built (`make capacity`, before the restart led by the refused group and the conversion moves at the parent's list array and the new leaf array), every load that misses is refused by fragmentation: the memory has room, but not in blocks of the order the refused array needs.
  - `capacity_ipv4` gets its first no-memory at route 169,996 of 262,144 in the result memory, which then holds 231,654 free entries, all in blocks of at most 128 entries, while a bitmap node's result array must grow to 108 entries. Exact-size result arrays return their tails as blocks of 1 to 8 pairs that seldom merge. The placement rule covers the node banks only, and the result memory has no rule against this yet. The load holds 180,304 routes at 1,001 refusals.
  - `capacity_vrfs` gets its first at route 163,096 of 262,144. A level-1 internal group of 28 units finds no block of order 5 in any bank of its window (banks 5 to 11 hold 9,000 to 16,000 free units each, in smaller blocks besides the reserve).
  - `capacity_hosts` gets its first at route 30,258 of 65,536 and holds 32,738 routes at 1,003 refusals. The level-1 internal groups (four quarter list arrays of order 8) find no bank of their window (banks 2 to 4) with blocks of order 8, because the level-1 nodes' own leaf arrays cut those banks into blocks of order 2 to 7. The placement model, once it follows the allocator's list order, reproduces this at route 30,010. A leaf gap of 5 for IPv6 nodes under a bitmap node, with the windows that go with it, places all ten replays of five random host tables in the model. It is specified, reviewed and not built (design review F9, F11 to F14).
  - `capacity_mixed` gets its first at route 106,187 of 163,840 and holds 148,919 routes at 1,000 refusals, with every lookup of the load checked against the model. An IPv4 level-0 internal group of 48 units finds no block of order 6 in banks 2 to 5.
  - In the model with the allocator's list order, the 4,096-VRF IPv4 table and review case F3 are refused at routes 251,236 and 249,436 by level-0 groups with windows of one bank, and the IPv6 pair load at route 54,386 (design review F10). These have no fix yet.
  - `capacity_early_bank`, `capacity_second_vrf`, `capacity_customers` and `capacity_aggregates` load in full. `capacity_ipv6_pairs` and `capacity_pair_density` have not been run.
- No top-level test reaches review case F6 (a split whose two groups fit only in one bank, and only when the leaf group takes its large block first), because it needs every bank of the leaf group's window but one unable to hold the group, which a fill through the command port cannot reach in the time of a test. The restart led by the refused group is tested by the engine unit test `move_lead_restart`. The leaf gap of 5 for IPv6 nodes under a bitmap node (design review F9, F11, F14) is specified and not built.
- A probe of `alloc_returning_tail_bank` saw IPv4 list groups move out of their bank when they grew while the bank still seemed to have room (a testbench estimate of 1,472 units of spare against a copy of about 60 units). The estimate counts ready blocks as free and is taken before each growth, not at the refusal, so it is not confirmed that the bank's spare covered the copy. The test now grows 96 fillers instead of 64 to reach its state.
- The worst command time of a move with both groups and restarts is estimated at about 860,000 cycles in the update engine specification and not measured. `move_bitmap_group` times one move of an internal group without a restart, 509 cycles for 32 level-2 bitmap nodes in `make test`. Its full size of 256 nodes, in `make test-long`, took 2,424 cycles, six times the 400-cycle share of one update at one million updates per second.
- The restart of a move in a later bank is covered only by the engine unit tests (`convert_move`, `split_removal_move`, `move_lead_restart`, `convert_removal_move`, `convert_leaf_move`). The conversion refusals at the parent's list array and at the new node's leaf array also run at the top level in IPv6 (`move_conversion_parent_list`, `move_conversion_leaf`), and removal, conversion and group moves run at the top level in both families (`move_removal_conversion_*`, `move_groups_*`, with the separate `move_removal_*` and `move_conversion_*` in `make test-long`), but no random test causes them. After a conversion moves the new node's leaf group, the internal window keeps the list's old leaf stage as a bound, so it can be narrower than the rule allows.
- `move_conversion_parent_list`, `move_conversion_leaf` and `move_bitmap_group` at 32 nodes fill their bank through the command port like the other bank-fill move tests, and took 216 to 226 CPU seconds each in CI's list on a machine at a load average near 30. The testbench has no backdoor fill of a bank yet.
- A copy between two banks waits at each switch between them, because the update paths give the copier one memory at a time: 160 cycles against 130 for a 64-element bitmap array (`make -C dv/unit/copy run`).
- `review_early_bank` now projects a 131,072-route /24 table per level within the windows its groups have, and passes. That projection ignores split tails, and the full-size load (`capacity_early_bank`) has not been run.
- A bank whose list arrays grow by copying refuses their growth while about a third of it is free, because the tail of a split block only serves smaller arrays (`churn_bank_full` had 10,096 free units in blocks of 4 to 32 at its first refusal before group moves were built). The allocator follows its specification here. With group moves built the load is no longer refused, but bank 2 reaches 68.9 percent, short of the test's 85 percent. The test now compares the free units of the node banks in total, and that check passes with 952 free units moved between banks 2 and 3 in the churn.
- `review_reserve_restore` fills its bank until the reserve is the only free block of order 9 or more (about 4,300 other units stay free in smaller blocks), not until an insert is refused, because group moves carry refused growth to the next bank. It reads the use and return of the reserve from the free lists, not from the allocator's flag, and audits the fill only at its end. The Murphi publication models leave out the restore's second anchor write.
- IPv6 internal nodes have no path compression. A /128 pair below its own /64 costs 32 units on levels 8 to 15, so stages 8 to 19 hold 12,288 such pairs instead of 32,768 (`review_ipv6_pairs`). Skip nodes and 2-unit lists are specified and reviewed, with their bit layouts, walk-stage decode, update cases and memory arithmetic, and are not built. Their placement rows for skip targets were changed after that review, when the placement model showed the reviewed rows refusing `capacity_ipv6_pairs` at route 15,858. The changed rows were then reviewed with three findings (design review F1 to F3), and two more rows followed from worked cases (F15, and the leaf gap F9). For a rebuilt last-level target whose range is full, F1 specifies a move of the group that holds its skip node.
- A /17 region holding two prefixes costs a 32-byte list and two results, 18.76 bytes per prefix against the 16-byte density target (`review_pair_density`). A 2-unit list for up to four entries is not built. The BGP-like table of the density target meets it.
- A bitmap node left with one prefix or one leaf child is not collapsed into a leaf. This arises only after a shrink was left out for lack of memory.
- Completion and freeing do not overlap the walk of the next command.
- The returning-block test of the result memory (`alloc_returning_tail_result`) needs the memory filled by about 390,000 inserts. It is in the `make capacity` list and has not been run. Its bank counterpart and the free-and-allocation test run in CI.
- No port or register shows whether an allocation was served by the allocator's drain or by the engine's retry after idle, so `alloc_returning_tail_bank` shows only that the command is served.
- A list group that empties opens again wherever the placement rule then points, so after churn in a full bank its array can sit in another bank (40 units moved from bank 2 to bank 3 in a probe). `alloc_churn_group` keeps one region of every node to keep free units comparable.
- The worst path of the last full `make synth` (run 4, the design as it stands) has 122.4 ps of setup slack before placement and any wire delay, from a node bank's response tag through the update bus arbiter to the engine's bus request register. Hold slack with an ideal clock is -1.9 ps at the fast corner, from a node bank write-data flop straight into a macro, which is repaired after clock tree synthesis in the node bank's layout.
- The update arbiter holds 57,302 cells in a unit synthesis, and the timing report of that unit run did not finish. Its paths are timed inside the full design (run 4).
- `make -C syn gate-test` and `make -C syn gate-reset` pass on the run 4 netlist (19 and 10 minutes). `gate-test` is two-state, so unknown values are checked only by `gate-reset`, and no planted netlist fault has been run through it. The Liberty functions of the cells were compared with the platform's Verilog models once, for the 75 cell types of run 2, outside any make target.
- One drawn mutant survives and is listed in `dv/mutants/known_survivors.txt`. M21 (reset value of the engine's completion-sent flag) is equivalent by inspection, since every path into the only state that reads the flag clears it, and its eqy proof over the flattened engine (26,988 partitions) was stopped. M34 (reset value of a placement valid flop), a listed survivor until the bank choice was rewritten for the placement counts, is now killed by the allocator unit test, and its unfinished eqy file stays in `formal/eqy`. M05 and M06 are proved equivalent by eqy in `make mutants`. M36 left the table because its line went with the old bank choice, so the table holds 31 rows.
- The reclamation queue proof is bounded to depth 64. The allocator's range queue and sequencers and the result memory have no proof.
- The full sizes of the reduced tests and the engine's full-size churn run only in `make test-long`, outside CI, and have not been run on the design as it stands, apart from the full `memory_exhausted`, which passed (1,195 CPU seconds).
- The lookup unit testbench still takes numbered seeds, because the named seeds tried miss two of its coverage bins (`list child rank 3+`, `read stage 1`).
- `make coverage` has been run only for five unit testbenches (lookup, copy, cmd, regs, engine), at 99.2 percent of lines and 99.1 percent of branch arms. The top-level list and the allocator unit have not run with coverage, and no exclusions are defined. The engine bench takes every read request at once, so the wait arms of the engine's read states are never reached there.
- CI misses its two-core timing aim, after two attempts at it. `.ci/run` took 95 minutes on two cores (`taskset -c 0,1`), under the 120-minute limit but not well under it, on the design before the reported free counts, whose two register tests add about 27 CPU seconds. On eight cores it took 23.5 minutes, within the 30-minute aim. The eleven bank-fill move tests (1,636 CPU seconds in the two-core run, each filling a bank through the command port), the mutant builds and runs (about 2,800) and the two equivalence proofs (about 1,200) are the largest costs left (implementation notes, CI run time).
- `make pnr` fails, and has not been run as one target. Run row by row (`make -C syn pnr-<layout>`), 21 of the 37 layouts pass on the design and settings as they stand, and the others miss or have no result (implementation notes, Layout results):
  - `node_bank` meets hold after clock tree synthesis with 7,435 hold buffers, 43 percent of its cells, but its detailed router was stopped for memory at 8.7 GB with 2,393 violations left in its second iteration. Its BUFx12f clock tree, set after that run, has been run only through the hold repair.
  - `update_walk` (own logic) goes through global routing with no overflow, setup +4.4 ps and hold +20.2 ps, and its detailed router was stopped for memory twice, at 9.4 GB with 2,593 violations at 30 percent of its first iteration.
  - `list_conversion` had 231 router violations left after the ninth iteration of the detailed router (35,630 after the first), in about 4.5 hours, when the run was stopped.
  - `update_arbiter` (four banks) diverges in global placement (`GPL-0305`) at the 2.6 percent utilisation that its 22,413 port bits give. On earlier settings it had -11.8 ps of setup at WC after clock tree synthesis, on a path that is now 155 ps shorter at synthesis, and -68.7 ps of hold at BC.
  - `update_build` misses its port budgets already at synthesis, by 240.4 ps at WC from `plan_i` to `write_o`, and has not been laid out.
  - `update_engine` (own logic) had 45 router violations left after seven iterations on its stubborn tiles, and `update_finish` was still in its detailed router, when the runs were stopped.
  - `root_table` (router stopped for memory at 13.5 GB, 5,290 violations and rising), `copier` (25,786 hold buffers, routing not finished), `update_move` (router stopped for memory), `update_shrink` and `update_apply` (stopped for memory) were run only on earlier settings. `walk_stage` passed there and was not run again. `result_memory` has never been run, and `alloc_front` and `update_access` have no result.
  - The detailed router takes 3 to 9.4 GB per layout on two cores, and 13.5 GB did not suffice for the root table, which with `gate-reset` beside it (11.3 GB) does not fit a 24 GB machine at the default of two jobs.
- Every port of a layout is timed against the ideal clock edge with a 50 ps minimum input delay, while the clock inside arrives 150 to 590 ps later, so the hold repair adds a delay of about the clock latency in front of every register that an input reaches through little logic. These hold buffers stand for the clock latency of the neighbouring unit, which the SDC does not model, and they are the largest cell count of the node bank, the copier and the update walk, and what makes their routing long.
- A path from one unit into another is timed in each layout only against the 500 ps budgets of its ports, and as a whole only before placement by `make synth`. No unit has been laid out together with its neighbours, and the full-size update arbiter has not been laid out (OpenSTA does not time its 47,000 input bits in a practical run).
