RAM wrappers
============

Every RAM of the switch is an ``als_ram_sp`` (one read or one write per
cycle) or an ``als_ram_1r1w`` (one read and one write per cycle) wrapper.
The default build makes them flops. With ``ALS_ASAP7_MACROS`` defined, a
wrapper of more than 4,096 bits is built from ASAP7 memory macros, and the
RAMs of the design then map as follows. Instances are under ``als_top``.

=============================  ===========================================  ====  ===============  ==========================  ======
RAM                            instance                                     kind  words x bits     macro                       macros
=============================  ===========================================  ====  ===============  ==========================  ======
frame buffer, 16 banks         ``u_bufsys.u_bm.g_bank[0..15].u_bank``       1RW   256 x 256        fakeram7_256x256, 1 each    16
frame table                    ``u_bufsys.u_bm.u_ftab.u_entries``           1RW   2,048 x 23       fakeram7_2048x39            1
cell link table                ``u_bufsys.u_bm.u_links``                    1R1W  2,048 x 11       fakeregfile_128x64          16
hash table, 2 banks            ``u_cls.u_hash.u_bank0``, ``u_bank1``        1RW   256 x 348        fakeram_256x128, 3 each     6
flow configuration             ``u_cls.u_flow.u_config``                    1RW   2,048 x 112      fakeram7_2048x39            3
policer flow summaries         ``u_cls.u_flow.u_police.u_summary``          1RW   1,024 x 127      fakeram_256x128             4
sequence state and hold slots  ``u_fwd.u_rfilt.u_fs_ram``                   1R1W  1,024 x 147      fakeregfile_128x64          24
queue entries                  ``u_fwd.u_qm.u_entry_ram``                   1R1W  4,096 x 32       fakeregfile_128x64          32
queue links                    ``u_fwd.u_qm.u_link_ram``                    1R1W  4,096 x 12       fakeregfile_128x64          32
queue free list                ``u_fwd.u_qm.u_free.u_free_ram``             1R1W  4,096 x 12       fakeregfile_128x64          32
schedule, dispatch entries     ``u_timing.u_sched.u_table.u_ram_dispatch``  1RW   4,096 x 56       fakeram_256x64              16
schedule, release entries      ``u_timing.u_sched.u_table.u_ram_release``   1RW   2,048 x 56       fakeram_256x64              8
sync sender slots              ``u_sync.u_perm.u_ram``                      1R1W  64 x 70          fakeregfile_64x64           2
sync slot diagnostics          ``u_sync.u_perm.u_dev_ram``                  1R1W  128 x 33         fakeregfile_128x64          1
PCF receive times              ``u_host.u_time_ram``                        1R1W  128 x 64         fakeregfile_128x64          1
port counters, 4 lanes         ``u_regs.u_counters.u_rx_lo`` and 3 more     1R1W  128 x 96         fakeregfile_128x64, 2 each  8
pulse counters                 ``u_regs.u_counters.u_pulse``                1R1W  128 x 64         fakeregfile_128x64          1
flow length counters           ``u_regs.u_counters.u_maxlen_lo``, ``_hi``   1R1W  512 x 64         fakeregfile_128x64, 4 each  8
stream counter banks           ``u_regs.u_counters.g_stream_bank[0..4]``    1R1W  512 or 128 x 64  fakeregfile_128x64          74
error log                      ``u_regs.u_error_log.u_ram``                 1R1W  64 x 82          fakeregfile_64x64           2
total                                                                                                                          287
=============================  ===========================================  ====  ===============  ==========================  ======

By shape that is 16 fakeram7_256x256, 4 fakeram7_2048x39, 10
fakeram_256x128 and 24 fakeram_256x64 (54 single-port macros), and 229
fakeregfile_128x64 and 4 fakeregfile_64x64 (233 two-port macros). The
stream counter banks hold a read copy of each region, so a counter read
never waits for the stream's writes. The table was produced by ``python3
dv/unit/ram/ram_map.py``, which elaborates the design in the macro build, counts the macros under every wrapper and
checks each count against the mapping rule of the testbench's model. Rerun
it whenever a RAM is added or resized. The policer row was counted from
the synthesis of ``als_cls`` (``make synth SYNTH_UNITS=als_cls``: 13
macros, of which the hash table has 6 and the flow configuration 3) and
the total from that of the whole top, because the script now stops on
the sized parameter value ``12'd2048`` of another wrapper.

Behaviour
---------

Both wrappers behave the same in either build.

- Read data appears in the cycle after the read and stays until the next
  read, through idle cycles and writes.
- ``als_ram_sp`` does a write when ``en`` and ``we`` are high and a read
  when ``en`` is high and ``we`` low.
- ``als_ram_1r1w`` reads and writes in the same cycle. A read of the
  address written in that cycle returns the old contents, and a read in
  the next cycle returns the new ones.
- Contents and read data are unknown until written and read. No wrapper
  has a reset, so every table RAM is cleared by its owner's sweep.

Macro mapping
-------------

A wrapper of more than 4,096 bits picks one macro shape and tiles it.
Banks of macros cover the depth, selected by the address bits above the
macro's row address, and the macros of a bank sit side by side across the
width. Unused bits of the last column are written as zero and never read.
The wrapper takes the shape whose tiling has the smallest footprint, where
a macro's footprint is its LEF size with the 2 um placement halo on every
side, rounded to the square micrometre. On a tie the first shape listed
below wins.

The single-port wrapper chooses among these ASAP7 fakeram macros, which
have no write mask.

==================  ======  =====  ==============  =========
macro               words   bits   LEF size (um)   footprint
==================  ======  =====  ==============  =========
fakeram7_256x256    256     256    33.25 x 84.0    3,278
fakeram_256x128     256     128    16.72 x 84.0    1,823
fakeram_256x64      256     64     16.72 x 42.0    953
fakeram7_256x32     256     32     8.36 x 42.0     569
fakeram7_2048x39    2,048   39     20.33 x 166.6   4,151
==================  ======  =====  ==============  =========

The two-port wrapper uses fakeregfile macros, because they are the only
macros of the platform with a separate read and write port. They carry a
write mask, which the wrapper drives to all ones on the used bits.

==================  ======  =====  ==============  =========
macro               words   bits   LEF size (um)   footprint
==================  ======  =====  ==============  =========
fakeregfile_128x64  128     64     8.36 x 33.6     465
fakeregfile_64x64   64      64     8.36 x 28.0     396
fakeregfile_32x46   32      46     6.08 x 16.8     210
==================  ======  =====  ==============  =========

The other fakeram shapes of the platform (64x256, 256x34, 128x64, 512x8
and the 64 and 32 word ones) would not be cheaper for any RAM of the
design, so we left them out to keep the wrappers short.

The macro pins are ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``
and ``rd_out`` for fakeram, and ``rclk``, ``ren_in``, ``raddr_in``,
``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in`` and
``wmask_in`` for fakeregfile. Both clock pins of a fakeregfile take the
core clock. The Liberty views give every macro a clock-to-output delay of
218 ps and a setup and hold time of 50 ps on every input.

Read side
~~~~~~~~~

The LEF and Liberty views say nothing about a macro's output after a
write, after an idle cycle, or on a read of the row being written in the
same cycle. We therefore rely on none of them. The wrapper registers the
bank of each read and selects that bank's macro outputs in the next cycle.
When the read data must outlive that cycle, a hold register takes a copy
and drives the output instead. In the macro build the read data therefore
arrives through the bank multiplexer about 218 ps after the clock edge,
where the flop build gives it at clock-to-output of a flop.

The two-port wrapper writes its macros one cycle late, from a register
that holds the address and data of the last write. A read of that address
takes its data from the register, so a macro is never read at the row it
writes in the same cycle, and a read of the address written in the same
cycle still finds the old contents in the macros. These registers cost
about twice the word width in flops per wrapper.

Simulation and synthesis
------------------------

The macro build needs the macro models in ``rtl/macros/`` (one file per
macro, listed in ``rtl/macros/macros.f``) and the define
``ALS_ASAP7_MACROS``. The models are our own and drive unknowns in every
case that the views leave open, so the simulator catches a design that
depends on one. Synthesis reads the define but not the models, and takes
the macros from the platform's Liberty and LEF files.

- Liberty, under the platform's ``lib/NLDM``: ``fakeram7_256x256.lib``,
  ``fakeram7_2048x39.lib``, ``fakeram_256x128.lib``, ``fakeram_256x64.lib``,
  ``fakeregfile_128x64.lib`` and ``fakeregfile_64x64.lib`` for the design
  as it is, and ``fakeram7_256x32.lib`` and ``fakeregfile_32x46.lib`` when a
  RAM chooses those shapes. The files have one corner, which serves both
  the WC and the BC corner.
- LEF, under the platform's ``lef``: the same names with ``.lef``.
- The flow settings that the macros need: ``ADDITIONAL_LIBS``,
  ``ADDITIONAL_LEFS``, ``WC_LIB_FILES`` and ``BC_LIB_FILES`` with the macro
  Liberty files added, ``MACRO_PLACE_HALO = 2 2`` and
  ``GDS_ALLOW_EMPTY = fake.*``.

Tests
-----

``dv/unit/ram/run_ram.py`` runs ``test_ram`` through ``tools/simrun.py``
for every shape in its list, in both builds. The shapes include every
macro-mapped shape of the design, one that stays flops, one for each
macro that the design does not use, and depths that are not a power of
two. Each run drives both wrappers with random reads, writes and idle
cycles (many of them reading the address written in the same or the
previous cycle), writes and reads back every word, and checks read data
every cycle against a Python model of each RAM. In the macro build it also
checks that every wrapper holds the macros that the mapping rule gives.
Add ``--sim verilator`` to run on Verilator.
