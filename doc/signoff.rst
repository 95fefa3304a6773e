Sign-off
========

Sign-off covers synthesis and static timing of both whole builds, a layout of
every unit alone, and a simulation of both synthesized netlists. Everything
runs through the stock OpenROAD flow scripts in ``$FLOW_HOME`` on the ASAP7
platform, with one clock of 2,778 ps (360 MHz), the flow configuration in
``syn/config.mk`` and the constraints in ``syn/constraint.sdc``. The reasons for the
port delays, the clock-tree clustering, the hold margin and the row halo
around macros are given beside those settings.

Synthesis and timing
--------------------

``make synth`` synthesizes both builds, or the one that ``BUILD`` names,
and fails when either fails. It keeps each unit of ``sx_nvme`` as a module of its own
(``syn/keep_units.tcl``), so the Yosys report counts cells per unit.
``make area`` prints that table again beside the unit budgets of
``syn/budgets.txt``. It fails when the build is over its cell limit or over
40 KiB of macros, and counts the units over their own budgets without
failing on them. Cells
exclude the RAM macros, and macro bytes count each macro at its full
capacity.

``make sta`` times ``1_2_yosys.v`` with the SDC and the slow-corner
libraries of the flow, and fails when any setup slack is negative.
``SYNTH_RESULTS=<folder>`` points it at another synthesis result. Recovery
and removal are not checked, because the reset net is not buffered before
placement. Hold is not checked before layout.

The table gives one ``make synth`` and ``make sta`` of each whole build on
the same RTL (commit f404f1b, whose RTL is that of the present tree). Cells
are given with the unit budget, and slack is the worst setup slack of the unit's endpoints in ps.

=====================  =====================  ============  ==================  ============  ===================  ==========  ================  ==========
unit                   client cells (budget)  client flops  client macro bytes  client slack  boot cells (budget)  boot flops  boot macro bytes  boot slack
=====================  =====================  ============  ==================  ============  ===================  ==========  ================  ==========
``sx_regs``            34,145 (11,000)        3,996         2,456               704.3         10,182 (8,000)       1,714       920               1,009.2
``sx_ctl``             1,873 (300)            178           0                   410.5         241 (300)            28          0                 1,284.0
``sx_arb``             33,062 (30,000)        4,158         1,248               405.5         10,026 (6,000)       1,499       0                 1,352.6
``sx_sqf``             10,361 (10,000)        1,918         552                 1,035.9       7,011 (7,000)        1,119       368               1,352.3
``sx_cmd``             9,282 (9,000)          1,450         7,432               1,151.9       7,608 (8,000)        1,327       3,040             1,119.8
``sx_adm``             12,080 (9,000)         1,522         2,024               876.6         6,194 (6,000)        1,023       552               1,555.4
``sx_prp``             20,424 (26,000)        2,857         920                 766.2         10,747 (12,000)      1,525       736               1,494.0
``sx_hmb``             3,768 (5,000)          446           368                 1,255.6
``sx_dma``             19,259 (17,000)        2,538         1,656               498.1         12,287 (11,000)      1,797       920               533.0
``sx_buf``             21,475 (32,000)        2,668         18,616              866.7         14,105 (14,000)      1,818       18,616            781.8
``sx_cpl``             26,502 (28,000)        4,064         4,872               732.6         7,926 (11,000)       1,279       1,432             998.9
``sx_irq``             4,568 (3,000)          486           368                 642.4         1,240 (1,500)        246         184               1,382.4
``sx_nvme`` top level  106                    1                                               106                  1
ports                                                                           338.4                                                            654.0
total                  196,905 (200,000)      26,282        40,512              338.4         87,673 (90,000)      13,376      26,768            533.0
=====================  =====================  ============  ==================  ============  ===================  ==========  ================  ==========

The client macros are 56 ``fakeregfile_32x46``, 7 ``fakeregfile_64x64``, 4
``fakeregfile_128x64``, 3 ``fakeram_256x64`` and 2 ``fakeram7_256x256``. The
boot macros are 34 ``fakeregfile_32x46``, 7 ``fakeram7_64x28``, 4
``fakeram_256x128``, 2 ``fakeregfile_128x64`` and 1 ``fakeregfile_64x64``.
The RAM wrappers put every array of 1,024 bits and more into macros, and the
1R1W wrapper folds narrow tables into macro words through the write mask and
picks the shape with the fewest macro bits.

``make sta`` meets timing on both netlists. The worst client endpoint is an
output port of ``sx_dma`` (338.4 ps), and the worst boot endpoint lies in
``sx_dma``, from a piece register into the context table macro (533.0 ps). The
client I/O CQ sizes of ``sx_cpl`` sit in two RAMs that are written from
flops in the cycle after a create, with the write enable as mask, so the CQ
decode of a create drives no macro pin. No path runs from an FTL input into
``sx_adm`` or ``sx_regs`` in one cycle, which ``make elab`` checks.

Units over budget
~~~~~~~~~~~~~~~~~

Both builds are under their cell limits. The client build came down from
205,324 cells by these cuts, each measured on its unit alone with
``make synth TOP=<unit>``:

- ``sx_cpl`` (3,365 cells): the list head and tail of a CQ are read through
  a one-hot select, and a create restarts the allocation tail through a
  one-bit zero flag instead of clearing it.
- ``sx_sqf`` (1,600 cells): payload registers that are only read behind a
  valid bit, a lane list or a state lost their reset, because an ASAP7 flop
  with reset has only an inverted output. The Delete I/O SQ vectors take one
  gate per bit.
- ``sx_irq`` and ``sx_ctl`` (1,548 cells): the drop and flush of a drain are
  served one function per cycle, and the constant and copied bits of their
  ports are set in ``sx_nvme``.
- ``sx_regs`` (about 1,500 cells): a tree pick for MSI-X reads, one flag pick
  per vector, and a resource-range check against one function per cycle.

Flow settings did not help. The ABC area script gave 216,475 client cells
and Brent-Kung adders instead of the flow's Kogge-Stone adders 205,075.
Cuts of ``sx_arb`` (925 client cells, with 224 more on boot), ``sx_cmd`` and
``sx_hmb`` (within the synthesis noise) were measured but not taken, because
each would need a layout that did not fit in the time. A cut of ``sx_adm``
(payload registers without reset and a shared look-up) was taken back,
because its client layout left two end-of-line violations on M4 at the read
pins of the slot function RAM. No cut that keeps their behaviour was found
in the merging event queue of ``sx_regs`` or in the byte-lane aligners of
``sx_buf``. The client build is 448 bytes under its macro limit, so little
per-function state can move into RAM. Eight client units and six boot units
are over their own budgets:

- ``sx_regs`` (both builds) keeps the firmware configuration registers and
  the event queue in flops, because ``sx_cmd``, ``sx_prp``, ``sx_arb`` and
  ``sx_irq`` read the configuration every cycle and the queue takes an event
  from each of eight sources in one cycle. On the client the per-function
  registers, the merging event queue (about 7,500 cells, its key compares
  and eight write banks) and the owner of each of 72 vectors add the rest.
- Client ``sx_arb`` keeps the admin queues of eight functions and the weight
  counts of each function in flops, and boot ``sx_arb`` its 8-deep tables,
  below the macro threshold.
- Client ``sx_irq`` and ``sx_ctl`` hold per-function coalescing and drain
  state, and ``sx_ctl`` the enable, drain and FLR state of eight functions.
- ``sx_adm`` (both builds) keeps the range of each function at its clear and
  the per-function Abort and park limits.
- ``sx_dma`` (both builds) keeps the slot ownership table and the
  completion gate in flops, and client ``sx_cmd`` the per-function counts
  and namespace checks.
- ``sx_sqf`` (both builds) keeps a read ID for each SQ with reads out, with
  the list of its reads, and the beat and slot state of each fetch tag in
  flops. Client ``sx_sqf`` also keeps per-function counts.
- Boot ``sx_buf`` is 105 cells over, which is within the spread between
  syntheses given below. Its cause was not looked into.

Cell counts move by up to about 350 between syntheses of units whose RTL
has not changed. Boot ``sx_arb`` moved from 9,588 to 10,449 cells with the
same RTL. Its ``sx_ctl`` inputs are now decoded from the state of each
function, which changes what synthesis can merge across the boundary, but
the cause was not looked into further. Two client syntheses that differed only in one flop and one
gate of ``sx_cmd_field`` gave ``sx_prp`` 20,128 and 20,478 cells.

The client macro bytes of ``sx_cmd`` (7,432), ``sx_cpl`` (4,872) and
``sx_adm`` (2,024) are above the macro shares that the design review gives
them (6,500, 3,500 and 1,024). ``syn/budgets.txt`` does not hold these shares
and ``make area`` does not check them.

Layout
------

A whole build (196,905 and 87,673 cells) does not fit one layout run on a
24 GiB machine, where 60,000 ASAP7 cells already take 18 GB, and the whole
client build ran out of memory in detailed route at 49 GB. We therefore lay
out each unit alone, the twelve client units and the eleven boot units, from
the same configuration and SDC. ``make pnr`` lays out every unit of both
builds, one at a time, and fails when any unit fails. ``BUILD`` limits it to
one build and ``TOP`` to one unit. It first checks that its unit lists name
every unit that ``sx_nvme`` instantiates. Each unit runs the flow from
synthesis to detailed route and finish, with all cores as threads
(``NUM_CORES``), and then ``scripts/pnr_report.tcl`` on the flow's reports
and final database. The unit's output goes to
``build/pnr/<unit>_<build>.log``, and the pass check's lines are printed. The
check
prints cells, core area, utilization, unrouted nets, router DRC violations,
and the worst and total negative setup and hold slack at the slow (WC) and
fast (BC) corners. It fails on a missing report or figure, when a net is
unrouted, when a DRC violation is left or when any slack is negative.

A unit laid out alone sees the rest of the design only through the port
delays of the SDC: 30% of the period as maximum and 2% as minimum delay on
every input and output. They are measured from the clock at one of the
unit's own flops (``-reference_pin``), so after clock-tree synthesis they
start from that flop's insertion delay, as they would from the far-end flop
in the whole build. The wires between units and the skew between the
reference flop and the far-end flop are not measured.
The 106 cells of ``sx_nvme``'s own logic (one flop, the gates that combine
unit outputs, and their buffers) belong to no unit, so they are timed by
``make sta`` but not laid out.

In ``syn/config.mk`` the clock tree clusters the clock pins of macros within 20 µm (``CTS_ARGS``), and
hold repair aims at 20 ps (``HOLD_SLACK_MARGIN``). Every run with the margin
ends with 7.4 ps or more of hold slack at the fast corner, and the runs
without it with 5.8 ps or more.

Unit results
~~~~~~~~~~~~

Each row is one ``make pnr`` run of a unit alone, on the RTL of release
1.0. Cells include the buffers, clock buffers and tie cells of the layout
and exclude RAM macros, fillers and tap cells. Utilization is the area of
every instance, macros included, over the core area. Slack is in ps, as the
worst slack and the total negative slack of the corner (worst / total). The
set-up column gives ``current`` for the present ``syn/config.mk``, ``no
margin`` for a run without the 20 ps hold margin, and ``stock tree`` for a
run with the stock clock-tree clustering.

===========  ======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============  =====================  =====================================
unit         build   cells   core area (µm²)  utilization  WC setup     WC hold   BC setup     BC hold   unrouted nets  DRC violations  set-up                 measured by
===========  ======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============  =====================  =====================================
``sx_regs``  client  17,671  7,019.2          42.9%        113.0 / 0    28.4 / 0  609.0 / 0    30.6 / 0  0              0               current                ``make pnr TOP=sx_regs BUILD=client``
``sx_ctl``   client  294     71.0             46.7%        1,111.2 / 0  35.2 / 0  1,111.2 / 0  40.4 / 0  0              0               no margin              ``make pnr TOP=sx_ctl BUILD=client``
``sx_arb``   client  31,448  10,532.3         42.2%        95.0 / 0     34.6 / 0  635.9 / 0    31.3 / 0  0              0               current                ``make pnr TOP=sx_arb BUILD=client``
``sx_sqf``   client  11,745  4,393.7          44.2%        521.1 / 0    37.5 / 0  968.0 / 0    26.8 / 0  0              0               current                ``make pnr TOP=sx_sqf BUILD=client``
``sx_cmd``   client  10,816  10,207.9         42.2%        454.5 / 0    42.3 / 0  811.2 / 0    22.3 / 0  0              0               current                ``make pnr TOP=sx_cmd BUILD=client``
``sx_adm``   client  11,446  5,134.9          43.2%        397.3 / 0    39.0 / 0  760.0 / 0    26.3 / 0  0              0               current                ``make pnr TOP=sx_adm BUILD=client``
``sx_prp``   client  24,082  8,651.8          42.5%        518.6 / 0    52.2 / 0  962.4 / 0    19.8 / 0  0              0               current                ``make pnr TOP=sx_prp BUILD=client``
``sx_hmb``   client  4,158   1,733.4          42.6%        350.4 / 0    44.8 / 0  757.3 / 0    30.0 / 0  0              0               no margin, stock tree  ``make pnr TOP=sx_hmb BUILD=client``
``sx_dma``   client  21,610  6,609.2          46.3%        564.8 / 0    36.1 / 0  860.3 / 0    21.2 / 0  0              0               current                ``make pnr TOP=sx_dma BUILD=client``
``sx_buf``   client  21,812  23,066.0         41.1%        554.1 / 0    54.9 / 0  856.1 / 0    30.1 / 0  0              0               current                ``make pnr TOP=sx_buf BUILD=client``
``sx_cpl``   client  37,444  14,795.1         41.6%        107.0 / 0    51.6 / 0  645.4 / 0    36.8 / 0  0              0               current                ``make pnr TOP=sx_cpl BUILD=client``
``sx_irq``   client  3,549   1,218.8          44.5%        918.2 / 0    33.7 / 0  1,025.2 / 0  27.4 / 0  0              0               no margin              ``make pnr TOP=sx_irq BUILD=client``
``sx_regs``  boot    12,044  4,901.5          43.3%        409.7 / 0    23.6 / 0  879.4 / 0    19.4 / 0  0              0               current                ``make pnr TOP=sx_regs BUILD=boot``
``sx_ctl``   boot    289     67.8             47.8%        1,111.2 / 0  38.2 / 0  1,111.2 / 0  37.9 / 0  0              0               no margin              ``make pnr TOP=sx_ctl BUILD=boot``
``sx_arb``   boot    11,200  3,509.1          42.5%        174.3 / 0    38.7 / 0  835.7 / 0    36.3 / 0  0              0               current                ``make pnr TOP=sx_arb BUILD=boot``
``sx_sqf``   boot    7,680   2,957.0          43.7%        523.8 / 0    50.8 / 0  993.3 / 0    8.2 / 0   0              0               no margin, stock tree  ``make pnr TOP=sx_sqf BUILD=boot``
``sx_cmd``   boot    9,566   6,495.5          42.8%        623.9 / 0    43.1 / 0  890.9 / 0    11.6 / 0  0              0               current                ``make pnr TOP=sx_cmd BUILD=boot``
``sx_adm``   boot    6,922   2,812.0          43.3%        517.7 / 0    39.8 / 0  849.8 / 0    19.2 / 0  0              0               current                ``make pnr TOP=sx_adm BUILD=boot``
``sx_prp``   boot    12,565  4,758.9          42.8%        896.7 / 0    33.4 / 0  1,007.7 / 0  9.7 / 0   0              0               current                ``make pnr TOP=sx_prp BUILD=boot``
``sx_dma``   boot    16,560  5,557.2          45.1%        632.8 / 0    37.5 / 0  896.3 / 0    15.8 / 0  0              0               current                ``make pnr TOP=sx_dma BUILD=boot``
``sx_buf``   boot    17,188  20,123.7         41.8%        542.6 / 0    44.8 / 0  848.6 / 0    35.5 / 0  0              0               current                ``make pnr TOP=sx_buf BUILD=boot``
``sx_cpl``   boot    10,057  4,758.9          42.5%        271.8 / 0    39.8 / 0  723.8 / 0    5.8 / 0   0              0               no margin              ``make pnr TOP=sx_cpl BUILD=boot``
``sx_irq``   boot    1,786   759.9            44.7%        913.5 / 0    44.5 / 0  1,023.2 / 0  29.0 / 0  0              0               no margin              ``make pnr TOP=sx_irq BUILD=boot``
===========  ======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============  =====================  =====================================

Function build
~~~~~~~~~~~~~~

The units below were laid out again after the functions and their repairs
were added, each once with the present set-up. The RTL of each unit at the
commit of its row has the logic of the present tree, except for client
``sx_regs`` and ``sx_cpl``.
Those were cut for area after their rows and have not been laid out again.
The rows of commits 12e10da, ded802f, dfe5d05 and f404f1b are from ``make pnr TOP=<unit>
BUILD=<build>`` runs on those commits, two to three side by side on eight cores. Both
``sx_adm`` builds of commit f404f1b ran side by side from synthesis, beside a
whole-build synthesis, on three threads (client) and two (boot). Their
detailed route took 17 minutes at 5.4 GB (client) and 12 minutes at 3.1 GB
(boot). Boot
``sx_regs``, ``sx_ctl`` and ``sx_arb`` were laid out again by ``make pnr
BUILD=boot`` on commit 34a0de3, before the area cuts, and gave exactly the
figures of their earlier rows. Client ``sx_regs`` ran out of memory in
detailed route twice, at 11.8 GB with a CI run beside it and at 13.6 GB in
its third optimization pass with a whole-build elaboration, two builds and
another layout beside it. Its row is from a third detailed route, alone on
four threads, started from the saved global route of those runs on the same
RTL and set-up. Both ``sx_cpl`` builds started detailed route from the saved
global route of a run stopped in detailed route, on the same RTL and set-up.
Client ``sx_cpl`` took 81 minutes in detailed route on four threads and
peaked at 11.7 GB, beside boot ``sx_cpl`` (39 minutes, 4.1 GB) and both
``sx_sqf`` layouts. Both ``sx_sqf`` builds ran from synthesis, and their
detailed route took 49 minutes at 4.9 GB (client) and 36 minutes at 3.3 GB
(boot) on two threads each.

===========  ======  =======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============
unit         build   commit   cells   core area (µm²)  utilization  WC setup     WC hold   BC setup     BC hold   unrouted nets  DRC violations
===========  ======  =======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============
``sx_regs``  client  9370f31  41,651  14,274.3         42.8%        7.7 / 0      38.1 / 0  580.5 / 0    32.4 / 0  0              0
``sx_ctl``   client  12e10da  2,223   545.4            46.6%        1,111.2 / 0  48.7 / 0  1,111.2 / 0  37.1 / 0  0              0
``sx_arb``   client  69fbbe1  40,015  13,242.0         43.1%        12.2 / 0     37.8 / 0  712.0 / 0    36.5 / 0  0              0
``sx_sqf``   client  12e10da  12,120  4,644.1          43.3%        290.3 / 0    31.1 / 0  885.4 / 0    25.7 / 0  0              0
``sx_cmd``   client  69fbbe1  11,268  10,213.3         42.2%        631.3 / 0    42.5 / 0  881.9 / 0    18.6 / 0  0              0
``sx_adm``   client  f404f1b  14,442  6,670.8          43.0%        303.0 / 0    61.3 / 0  730.2 / 0    32.2 / 0  0              0
``sx_prp``   client  69fbbe1  24,625  8,782.9          42.4%        433.6 / 0    45.5 / 0  929.4 / 0    22.3 / 0  0              0
``sx_hmb``   client  54bdd92  4,168   1,737.9          42.7%        317.7 / 0    41.1 / 0  745.0 / 0    29.4 / 0  0              0
``sx_dma``   client  69fbbe1  25,197  8,899.6          44.3%        351.5 / 0    36.7 / 0  801.5 / 0    23.6 / 0  0              0
``sx_buf``   client  69fbbe1  23,018  23,362.2         41.2%        571.7 / 0    50.6 / 0  863.1 / 0    13.0 / 0  0              0
``sx_cpl``   client  1a9a974  34,059  14,716.4         41.8%        316.7 / 0    52.6 / 0  719.6 / 0    26.2 / 0  0              0
``sx_irq``   client  12e10da  5,650   1,939.3          45.4%        176.4 / 0    39.6 / 0  1,035.6 / 0  27.1 / 0  0              0
``sx_regs``  boot    ded802f  12,677  4,985.1          43.5%        558.1 / 0    41.2 / 0  864.7 / 0    22.9 / 0  0              0
``sx_ctl``   boot    12e10da  285     71.0             47.8%        1,111.2 / 0  37.9 / 0  1,111.2 / 0  37.2 / 0  0              0
``sx_arb``   boot    1a843d4  11,096  3,505.9          42.6%        328.1 / 0    37.2 / 0  911.9 / 0    36.1 / 0  0              0
``sx_sqf``   boot    12e10da  7,655   2,954.0          42.7%        248.8 / 0    38.5 / 0  897.1 / 0    22.7 / 0  0              0
``sx_cmd``   boot    69fbbe1  9,070   6,275.5          42.6%        585.5 / 0    62.6 / 0  869.4 / 0    22.1 / 0  0              0
``sx_adm``   boot    f404f1b  7,081   2,872.4          43.9%        439.7 / 0    45.5 / 0  813.9 / 0    14.1 / 0  0              0
``sx_prp``   boot    69fbbe1  12,697  4,781.3          42.9%        875.0 / 0    37.4 / 0  997.8 / 0    21.9 / 0  0              0
``sx_dma``   boot    69fbbe1  17,224  5,772.6          45.0%        333.5 / 0    43.0 / 0  857.2 / 0    17.1 / 0  0              0
``sx_buf``   boot    69fbbe1  16,689  20,123.7         41.6%        465.3 / 0    42.0 / 0  818.1 / 0    28.3 / 0  0              0
``sx_cpl``   boot    dfe5d05  9,882   4,758.9          42.6%        345.6 / 0    44.5 / 0  765.5 / 0    18.2 / 0  0              0
``sx_irq``   boot    12e10da  1,698   734.8            45.5%        913.2 / 0    41.9 / 0  1,024.4 / 0  29.7 / 0  0              0
===========  ======  =======  ======  ===============  ===========  ===========  ========  ===========  ========  =============  ==============

The runs on commits 69fbbe1 and cea9fd4 (the earlier layouts of ``sx_adm``) took 20 minutes (boot ``sx_cmd``)
to 81 minutes (client ``sx_arb``) each, with one to three layouts side by
side on eight cores (``NUM_CORES`` 1 to 3), and peaked at 2.6 GB (boot
``sx_adm``) to 13.4 GB (client ``sx_arb``). The detailed route of client
``sx_regs`` took 49 minutes and peaked at 14.1 GB. Client ``sx_regs`` and
``sx_arb`` end with 7.7 ps and 12.2 ps of setup slack at the slow corner.

On the RTL of release 1.0, detailed route of client ``sx_arb`` started from
the saved global route of its first run, on the same RTL and set-up. It had
17.5 ps of setup slack after global route and 95.0 ps at the end. Its worst
path starts at ``ctl_i`` and runs through the SQ configuration compare and
the pick ring into the count table.

On the RTL of release 1.0, on eight cores, with one to four other layouts
beside each run, the units laid out with the present set-up took 20 to 59
minutes from synthesis to the end of the pass check (``NUM_CORES`` 2 to 4),
and detailed route peaked at 2.6 GB (boot ``sx_adm``) to 11.5 GB (client
``sx_cpl``, 37,444 cells).

Runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~

After the area cuts, three client runs did not pass. On commit 12e10da,
``sx_adm`` with its area cut ended with two end-of-line violations on M4 at
two read-data pins of the slot function RAM, so the cut was taken back and
the unit is as in its row above. On commit ded802f, the detailed route of
``sx_regs`` was killed for lack of memory at 13.5 GB in its second
optimization pass, after 76 minutes, with four other layouts, a synthesis
and test builds beside it. On commit 4643721, ``sx_cpl`` was stopped after
clock-tree synthesis to leave memory for the checks of the final tree.

Four units passed only after earlier runs ended before the end of detailed
route: client ``sx_cpl`` and ``sx_buf`` in their third run, client
``sx_prp`` in its second and boot ``sx_regs`` in its fourth. The earlier runs
were stopped for time or ran out of memory with other layouts beside them.
Each ended with the slack below after global route, at the worse of the two
corners, in ps. A blank was not recorded. Each was a ``make pnr
TOP=<unit> BUILD=<build>`` run.

===========  ======  ===  ============================================================  ========================  =======================  =========
unit         build   run  ended                                                         setup after global route  hold after global route  set-up
===========  ======  ===  ============================================================  ========================  =======================  =========
``sx_cpl``   client  1    in the first detailed-route pass, without a result
``sx_cpl``   client  2    stopped in the second detailed-route pass                     91.2                      18.3                     current
``sx_buf``   client  1    stopped at the start of detailed route                        532.2                     0.8                      no margin
``sx_buf``   client  2    out of memory in detailed route, at 9.1 GB                                                                       current
``sx_prp``   client  1    stopped for time at the start of detailed route               486.8                     23.7                     current
``sx_regs``  boot    1    stopped at the start of detailed route, older RTL
``sx_regs``  boot    2    stopped in detailed route, older RTL                          464.5                     26.0
``sx_regs``  boot    3    stopped for time in the third detailed-route pass, older RTL  464.5                     26.0                     current
===========  ======  ===  ============================================================  ========================  =======================  =========

Gate-level simulation
---------------------

``make gls`` simulates the ``1_2_yosys.v`` netlist of both builds, and runs
``make synth`` first for a build whose netlist is older than the RTL. Two
checks run on each netlist:

- The harness runs ``rw_multi`` unchanged, with seed 1 on the client build
  and seed 3 on the boot build: PRP reads and writes on two to four I/O
  queues, admin commands to firmware, CQEs and MSI-X, under the same
  reference-model checks as in RTL simulation. ``tb_top.sv`` needs no change,
  because the netlist keeps each port struct as one vector with the same
  bits. Every flop starts at a random value.
- Icarus starts the netlist with every flop and macro output at X and every
  input idle (``gls_idle.sv``), runs the clock for 4 cycles, holds ``rst_n``
  low for 16 and checks that each of the 26 valid, ready, interrupt and status
  outputs of ``sx_nvme`` is 0 or 1 in the last reset cycle and in each of the
  100 cycles after it (``gls_xcheck.sv``).

Icarus takes the platform's standard-cell models. The Verilator model takes
each cell from its function in the platform's Liberty files, which Yosys
flattens into the units, because Verilator did not get through the platform's
models of a whole build in reasonable time (27 minutes to convert them on the
client netlist, and 13 of about 290 C++ files compiled 15 minutes later).
Both simulators use the macro models of ``dv/unit/ram``, which ``tb_ram``
checks against the RAM wrappers for every macro shape the two builds use. A
disabled macro port gives random bits in Verilator and X in Icarus.

On the RTL of release 1.0 (commit 6d52902) both checks pass on both
netlists. Without synthesis, and with four layout runs and a CI run beside
it, ``make gls`` took 26 minutes for both builds and at most 4.2 GB. On commit
6552b56, with the netlists of the synthesis of commit 1a843d4, both checks
pass on both netlists, in 16 minutes and at most 5.3 GB with unit layouts
beside it. On commit 1a9a974, with the netlists of the table above, both
checks pass on both netlists, in 31 minutes and at most 5.2 GB with four unit
layouts beside it. On commit f404f1b, whose RTL is that of the present tree,
with the netlists of the table above, both checks pass on both netlists, in
13 minutes and at most 5.1 GB, with a unit layout and a mutant run beside
it for its first 8 minutes. On commit 49fa974
``rw_multi`` failed on both netlists,
because ``read_slang`` left array elements written only under reset without
a driver. Those elements are now written outside reset too, and
``make elab`` fails on any element driven only by X.

The simulation has no delays, so it checks the function of the netlist, not
its timing. The reset check drives no traffic, so a flop without reset that
stays X after reset is found only when it reaches a control output while the
inputs are idle.

Every run of the ``make -C dv/tb test`` lists was also run once on the
``make gls`` binaries of an older RTL, before the completion gate of
``sx_dma``. All 96 client runs and 78 boot runs passed. No make target
repeats this, and it has not been run on the present RTL.
