Route tables for measurement
============================

The density, update-rate and capacity figures are measured on route tables that the testbench generates itself. No outside route data is used. The generator is ``dv/tests/route_tables.cpp``, and every parameter below is a constant there. A table is fixed by its name: the name is hashed (64-bit FNV-1a) into the seed of a ``std::mt19937_64``, and only the raw output of that generator is used, so a table comes out the same with any C++ standard library.

BGP-like IPv4 table
-------------------

We want a table that looks like an Internet BGP table to the trie: mostly /24 prefixes, and prefixes clustered inside the address blocks that registries hand out, because that clustering decides how many prefixes share a node.

Prefix lengths are taken in exact shares of the table size (rounded by largest remainder) and then shuffled.

.. list-table:: Prefix lengths, parts per 10,000
   :header-rows: 1

   * - Length
     - Parts
     - Length
     - Parts
   * - /8
     - 5
     - /20
     - 500
   * - /10, /11
     - 5 each
     - /21
     - 450
   * - /12
     - 10
     - /22
     - 1,200
   * - /13
     - 15
     - /23
     - 1,000
   * - /14, /15
     - 20 each
     - /24
     - 5,970
   * - /16
     - 250
     - /25, /26
     - 20 each
   * - /17
     - 100
     - /27, /28
     - 15 each
   * - /18
     - 130
     - /29, /30, /32
     - 10 each
   * - /19
     - 220
     -
     -

So 59.7 percent of the prefixes are /24, followed by /22, /23, /20, /21, /16 and /19. One percent are longer than /24 and 0.8 percent shorter than /16. We chose these shares to follow the usual shape of a public BGP table and did not take them from a particular table.

Clustering works through allocated blocks:

- The generator first draws one block for every five prefixes of the table. A block has a length drawn from the second table below and a random base whose first octet is 1 to 223, excluding 10 and 127.
- Each block gets a weight drawn from a Pareto distribution of shape 1.5, so a few blocks hold many prefixes and most hold one or two.
- A prefix of /16 or longer is placed in a block no longer than itself, chosen by weight, at random bits below the block length. The block aggregate itself can be drawn in this way.
- A prefix shorter than /16 is placed alone at a random unicast address. So is a prefix whose blocks gave only duplicates in 64 draws.

.. list-table:: Block lengths, parts per 10,000
   :header-rows: 1

   * - Length
     - Parts
   * - /12, /13, /14
     - 300, 500, 800
   * - /15, /16
     - 1,000, 2,400
   * - /17, /18, /19
     - 800, 900, 1,300
   * - /20, /21, /22
     - 1,000, 500, 500

Prefixes are loaded in the order they are generated, which is random. Next hops are random 20-bit values. ``BgpTableMaker::another`` draws further prefixes from the same blocks and length shares, never repeating one already made. The update-rate test takes its new prefixes from there.

Evenly spread IPv4 table
------------------------

The comparison table has the same length shares, but every prefix is drawn uniformly over the whole 32-bit space. This is the least clustered case. At 16,384 prefixes about 14,300 of them are alone in their node region, as the specification's memory arithmetic assumes.

Tables in many VRFs
-------------------

Two capacity profiles spread small BGP-like tables over many VRFs. Each VRF gets its own IPv4 table from the BGP-like generator, named after the profile and the VRF (for example ``bgp-ipv4-vrfs vrf 17``). A table of 64 prefixes draws 12 blocks. An IPv6 table is a BGP-like table of its own name (``mixed-vrfs ipv6 vrf 17``) moved below 2001:db8::/32, so its prefixes lie 32 bits deeper and its leaves take 4 units. All routes of a profile are then shuffled together with the seed of the profile's name, so the VRFs fill side by side.

.. list-table::
   :header-rows: 1

   * - Profile
     - VRFs
     - Routes per VRF
     - Routes
   * - ``bgp-ipv4-vrfs``
     - 0 to 4,095
     - 64 IPv4
     - 262,144
   * - ``mixed-vrfs``
     - 0 to 1,023
     - 128 IPv4 and 32 IPv6
     - 131,072 IPv4 and 32,768 IPv6

At 32 to 128 prefixes a table the exact length shares round to /16 to /24 only, or /48 to /56 below the IPv6 prefix, so these profiles hold none of the rare short and long prefixes. No two routes of a profile are alike, which the reference model confirms by holding every one of them.

IPv6 profiles
-------------

These follow the IPv6 capacity cases of the design review. All addresses lie in 2000::/3.

.. list-table::
   :header-rows: 1

   * - Profile
     - Routes
     - Structure
   * - Customers
     - 65,536 /64
     - 16 provider /32s, each with 8 pools of one /48, each pool holding 64 customer /56s at random positions. Every customer announces its /64s 0 to 7, and not the /56 itself.
   * - Aggregates
     - 65,536 /48
     - 16 provider /29s, each with 512 random /41 regions, each region holding eight /48s at random positions
   * - Hosts
     - 65,536 /128
     - Random addresses, no two alike

The routes of the customer and aggregate profiles are shuffled before loading.

Named tables
------------

.. list-table::
   :header-rows: 1

   * - Name
     - Generator
     - Used by
   * - ``bgp-ipv4-16k``
     - BGP-like, 16,384 prefixes
     - ``density_bgp``, ``measure_updates``
   * - ``even-ipv4-16k``
     - Evenly spread, 16,384 prefixes
     - ``density_even``
   * - ``bgp-ipv4-256k``
     - BGP-like, 262,144 prefixes
     - ``capacity_ipv4``
   * - ``customers-ipv6``
     - Customer profile
     - ``capacity_customers``
   * - ``aggregates-ipv6``
     - Aggregate profile
     - ``capacity_aggregates``
   * - ``hosts-ipv6``
     - 65,536 host routes
     - ``capacity_hosts``
   * - ``bgp-ipv4-vrfs``
     - BGP-like, 64 prefixes in each of 4,096 VRFs
     - ``capacity_vrfs``
   * - ``mixed-vrfs``
     - BGP-like, 128 IPv4 and 32 IPv6 prefixes in each of 1,024 VRFs
     - ``capacity_mixed``

Shape of the 16K tables
-----------------------

A node at level L holds the prefixes of lengths 8L+1 to 8L+8 below one (8L+1)-bit path, so what costs memory is how many prefixes share such a region. For the two 16K tables the counts are these.

.. list-table:: Node regions by the number of prefixes they hold
   :header-rows: 1

   * - Table
     - 1
     - 2
     - 3
     - 4 to 16
     - 17 or more
   * - ``bgp-ipv4-16k``
     - 2,676
     - 1,103
     - 638
     - 1,048
     - 79
   * - ``even-ipv4-16k``
     - 14,310
     - 914
     - 64
     - 13
     - 0

Regions of two prefixes are the costly case (a list node and two results), and the BGP-like table has more of them than the evenly spread one while having far fewer lone prefixes.

Measurement
-----------

Density
~~~~~~~

A table is loaded into one VRF through the command port, with no lookups running, and the testbench then waits until the allocator is quiet, which means its free and held counts have not moved for 2,000 cycles. Occupancy is read through the testbench backdoor. Every unit of a node bank and every result entry that is not on a free list counts as occupied, which includes the allocator's ready blocks and anything still held. A unit is 8 bytes and a result entry 20 bits. Root table entries are not counted. The audit then checks that the table in memory equals the model and that reachable, free and held space add up to each memory.

``density_bgp`` fails above 16 bytes per prefix. ``density_even`` reports its figure and is not judged.

Update rate
~~~~~~~~~~~

``measure_updates`` loads ``bgp-ipv4-16k`` as above and starts lookups in 74.4 percent of cycles, evenly spaced, with keys mostly near the table's prefixes. It then queues 2,000 commands at once: 1,000 inserts of new prefixes from ``BgpTableMaker::another`` and 1,000 deletes of loaded prefixes, mixed in an order fixed by the seed name ``update-order``. Every lookup result is checked against the model as in any other test.

The clock starts when the commands are queued and stops in the last cycle in which a free or held count moved after the last completion, confirmed by 2,000 cycles without a move. The test fails above 400 cycles per update. It also reports these, for information:

- the largest number of bank units and result entries held at once (reclamation queue, tails on their way back to the free lists and ready blocks);
- the reclamation lag, from the cycle after the commit that unlinked a block until both its first and its last unit have been seen on a free list or in a table again;
- the change of CNT_UPD_STALL over the run.

The free lists are walked every 32 cycles and the tables at every commit. A unit that is taken again between two walks is seen only at the next commit, and a unit parked in a ready block only when it is used, so the lag is an upper bound.

Capacity
~~~~~~~~

The capacity tests run outside CI under ``make capacity``. Each loads its table with up to 16 commands outstanding and no lookups, and the model follows the completions. A no-memory completion does not stop the load, and the first one is reported with the free space and the largest free block of every memory at that point. The load stops after 1,000 refusals. The test then reports the routes held and the bytes per route held, counted as for density, and fails when any route was refused.

``capacity_mixed`` runs with lookups in 74.4 percent of cycles, evenly spaced, through the whole load, with keys near the prefixes already sent. Every result is checked against the model, so its inserts go one at a time and a refused one can be withdrawn from the model. It reports the lookup share it reached and fails below 74.4 percent.

``make capacity`` runs the tests of ``dv/tests/capacity_list.txt`` with ``TEST_JOBS`` at a time. By default that is one per core, or fewer when the available memory holds fewer runs of ``CAPACITY_TEST_MB`` (1,024 MB). The largest model, that of ``hosts-ipv6``, takes 266 MB on its own.
