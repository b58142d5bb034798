Physical design
===============

We lay out the block unit by unit on ASAP7 with the stock OpenROAD flow, because the whole large build (3,015,267 cells after ``make synth`` of commit 434b84b) is past what one layout can take.
``make pnr`` runs each block of ``PNR_BLOCKS`` in turn and then prints the sign-off table below.
It runs outside the per-landing CI.
The tool commands behind it are in ``tools/`` (``tools/README.rst``).

Flow
----

Each block goes through these steps, in ``build/pnr/<block>``:

- Synthesis of the unit at the slow corner, as ``make synth-unit`` does, keeping the inner stages for the equivalence proof.
  ``make pnr`` passes the margin of area recovery of ``make synth-unit`` (``SYNTH_AIM``, 0.92 unless the command line sets another) to this step, and each block records the margin of its last synthesis (``synth.stamp``).
- The OpenROAD flow from floorplan to GDS with ``pnr/config.mk`` and the constraints of ``syn/layout.sdc``, timed at the slow (``WC``, 0.63 V, 100 C) and fast (``BC``, 0.77 V, 0 C) corners. The RAM macros come from the platform's ``fakeram7`` and ``fakeregfile`` LEF and Liberty files, and the macro placer sets them with a 2 um halo.
- An equivalence proof of the routed netlist against the unit's RTL, with the macros compared at their pins. A proof that is not decided fails the block.
- ``pnr/report.py``, which reads the flow's reports and fails on any miss or on a report that it cannot find or parse.

A block is named by its unit for the large build, or ``<unit>.small`` for the small build's parameters.
A block whose ports need a longer die edge than its cells give has its own utilization in ``pnr/blocks/<block>.mk``.
``gmd_drsd_front`` has its own utilization as well, 30 %.
At the default 45 %, global routing left a band near the top edge of the die at up to 274 % of what detailed routing can fill, and the flow stopped.
``gmd_llr_assembler`` has a hook of its own instead (``pnr/macro_pin_keepout.tcl``), which closes M3 and M5 at the pin edge of its register file macros, as described below the table.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - constraint
     - value
   * - clock ``clk``
     - 2.78 ns, 50 ps uncertainty for setup and for hold
   * - input delay, every input but ``clk``
     - 700 ps maximum, 50 ps minimum, after the reference pin's clock
   * - output delay, every output
     - 700 ps maximum, 50 ps minimum, before the reference pin's clock
   * - reference pin of the port delays
     - clock pin of the first register that ``all_registers -clock_pins`` returns
   * - false path from ``rst_n``
     - floorplan and global placement only

The port delays stand for neighbouring units on the same clock, which take up to a quarter of the period on each side of a port.
Those units hang on the same clock tree, so the delays are referred to the clock pin of one of the block's own registers (``-reference_pin``).
Before clock tree synthesis the pin sees the ideal edge.
After it, every port path starts or ends at the pin's propagated arrival at the corner being timed, which stands for the neighbour's launch or capture clock, so port paths see the same insertion delay as register-to-register paths.
The pin is picked when the constraints are first read, and every step writes its name into the constraints that it passes on.

The timer gives an input path no credit for the part of the clock tree that the reference pin shares with the capturing register, as it does for register-to-register and output paths.
An input's hold check therefore sets the early arrival at the reference pin against the late arrival at the capturing register, so hold repair must cover the difference on the input as well, about 26 ps at the slow corner and 17 ps at the fast corner in ``gmd_linear_det.small``.

A block without registers (``gmd_inv_pack``) has no clock tree and no reference pin, so its port delays stay on the ideal edge at both ends.

The false path is the only timing exception.
The synchronous reset fans out to every register, and synthesis leaves its buffers to layout.
Before they exist the reset's delay means nothing, so its paths are left out of the floorplan repair and timing-driven global placement.
The hook ``pnr/time_reset.tcl`` takes the exception back at every later placement step and at clock tree synthesis, so the constraints written after the clock tree time the reset like any other input.

Hold is repaired after clock tree synthesis to 20 ps above zero (``HOLD_SLACK_MARGIN``) by ``pnr/hold_repair.tcl`` with no cap on the buffer count.
The flow's own repair stops at a buffer count of a fifth of the design, which left ``gmd_det_seq`` with 645 hold misses at the fast corner.
Most of the buffers pad short register-to-register paths, whose delay must cover the skew of the clock tree and the 50 ps uncertainty, which applies to hold as well.
The margin covers what routed wires take from such paths, which was up to 8 ps in ``gmd_det_seq`` without it.
A block's own file raises the margin where routed wires took more (``pnr/blocks/<block>.mk``, with the reason in each file).
A block's file can also keep setup slack aside while hold is padded (``HOLD_REPAIR_SETUP_MARGIN``).

Pass marks
----------

A block passes when every net is routed, the router reports no DRC violation, and setup and hold slack are zero or more at both corners.
The slack comes from the final step's extracted parasitics, per corner (``pnr/signoff.tcl``).

Blocks
------

The default ``PNR_BLOCKS`` of ``make pnr`` holds the 25 blocks of the table below, each named with the section that gives its current row.
Every unit of the large build is laid out whole, except these:

- The linear detector is laid out at the small build's size (``gmd_linear_det.small``), and its soft-symbol unit ``gmd_soft_sym`` whole. The large build's ``gmd_linear_det`` is not laid out. Its last layout, from commit 4deed7b with 141,298 cells after synthesis, predates the soft-symbol unit, and with that unit it has 354,534 cells after ``make synth-unit`` on commit c836d3f.
- The SIC lane array is laid out as its coefficient tables ``gmd_sic_coef`` and one lane ``gmd_sic_lane``, because its 18 lanes are identical instances. The array's own side memory and valid pipeline are not laid out.
- The inverter is laid out unit by unit (Inverter unit by unit). Its single-block schedule is laid out at the small build's size (``gmd_inv_single.small``), and the large build's schedule ``gmd_inv_block`` is not laid out, nor is the inverter's own module around its units. The LDL^H core takes no build parameters, so ``gmd_ldl_core`` is the full-size core.
- The top level, which only connects the units, is not laid out.

A row is older than its RTL where the block's sources changed after the row's commit, and the last column gives those changes, read from the history.
Package constants and functions that a block does not use are not counted.

.. list-table::
   :header-rows: 1

   * - block
     - current row
     - RTL commit
     - changes since the row's commit
   * - ``gmd_det_seq``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_job_ctrl``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_llr_assembler``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_state_mem``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_chan_ingest``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_min_tracker``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_cand_gen``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_gram_array``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_soft_sym``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_linear_det.small``
     - Layouts with the filtered noise on the bias scale
     - f61585a
     - none
   * - ``gmd_drsd_front``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_perm_chol``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_sic_coef``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_sic_lane``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_demapper``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_ldl_core``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_inv_cpl``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_inv_post``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_inv_pack``
     - Layouts with the filtered noise on the bias scale
     - f61585a
     - none
   * - ``gmd_inv_gnorm``
     - Layouts with the filtered noise on the bias scale
     - f61585a
     - none
   * - ``gmd_inv_gnoise``
     - Layouts with the filtered noise on the bias scale
     - f61585a
     - none
   * - ``gmd_inv_single.small``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_inv_hline``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_cmat_mul``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none
   * - ``gmd_inv_front``
     - Layouts with port delays on a register clock pin
     - 59257f7
     - none

Every block's current row is a layout with the present constraints.

Results
-------

We ran the blocks with the per-block step that ``make pnr`` loops over, one or two at a time, and the figures below are those that ``pnr/report.py`` prints for them (``make pnr-report``), with the cells after synthesis from the same run's synthesis log.
Cells after layout count the taps, the clock tree and the repair buffers, and leave out fillers and decaps.
Area is that of the cells and macros, and utilization is that area over the core.
Every block in the table has every net routed, no DRC violation after detailed routing, and a routed netlist that the equivalence check proved equal to its RTL.

The table gives the commit of each block's RTL.
Commit 2a40248 is the RTL before three changes, and commit 745cd6b holds all three:

- the DRSD stored factor, in ``gmd_drsd_front`` and ``gmd_perm_chol``
- the timing changes of the demapper and of the inverter's block multiplier, reciprocal and LDL^H elimination, at unchanged latency
- the ill-conditioning flag, in ``gmd_inv_post``, ``gmd_ldl_core`` and ``gmd_inverter``

Commit 4deed7b adds the last timing change of ``gmd_inv_post`` and leaves every other unit as it was in commit 745cd6b.
Commit 9517fdc has the same RTL as commit 4deed7b, file for file, with a newer layout script and report reader.
The script synthesizes again when a source is newer than the last run and stamps the synthesis margin, and the reader fails on a corner with no timed path, a repeated corner line and a slack file older than the route.

We laid out 13 blocks again from commit 9517fdc, two at a time with two threads each: every block in the table except ``gmd_linear_det``, ``gmd_ldl_core`` and ``gmd_inverter.small``.
All 13 pass, and each gave the same cells after synthesis and the same figures after layout as its earlier layout, to the last digit.
That layout was from commit 745cd6b for ``gmd_drsd_front``, ``gmd_perm_chol`` and ``gmd_demapper``, and from commit 2a40248 for the other ten.
Each run was limited to 10 GB of address space, and the detailed route of ``gmd_state_mem`` stopped at once under that limit, because the router reserves 14.2 GB of address space for the routing grid of its 507,000 um2 core, about 18 GB in all.
We took that run on from its own global route under a 22 GB limit, through the detailed route, the final report and the equivalence check, and the router then used at most 3.8 GB of memory.
``gmd_ldl_core`` was laid out alone for the first time from commit 4deed7b, and again from commit adad71b, whose LDL^H core rounds the elimination's result in a stage of its own and is the core of release 1.0 (commit 434b84b has the same core, file for file). Both pass.
``gmd_linear_det`` was laid out again from commit 4deed7b, because it shares ``gmd_lindet_round`` with the demapper, which gained the parameter ``GUARD_REG``.
Its default keeps the registered guard stage that the linear detector uses, and the new layout gave the same figures as the one from commit 2a40248, to the last digit.
``gmd_inverter.small`` was laid out again from commit 745cd6b and failed, as described below the table, and its row comes from commit 3f82c8e, which adds the inverter's input registers (Block Hermitian inverter, "Input registers") to the RTL of commit 9517fdc.

The row of ``gmd_llr_assembler`` now comes from a later layout from commit 5e3df77, whose output buffer holds 128 beats (commit d57f8aa), described below the table.

The widths that changed in ``gmd_drsd_pkg`` are used only by the DRSD front end, the Cholesky unit and the inverter.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
   * - ``gmd_det_seq``
     - 9517fdc
     - 7,458
     - 13,573
     - 0
     - 1,313.0
     - 7.6
     - 902.0
     - 50.0
     - 1,119.5
     - 7.6
   * - ``gmd_job_ctrl``
     - 9517fdc
     - 9,250
     - 14,792
     - 0
     - 1,742.0
     - 60.6
     - 943.4
     - 96.0
     - 1,141.7
     - 18.8
   * - ``gmd_llr_assembler``
     - 5e3df77
     - 18,073
     - 34,255
     - 7
     - 5,846.5
     - 57.2
     - 957.0
     - 84.1
     - 1,155.7
     - 15.4
   * - ``gmd_state_mem``
     - 9517fdc
     - 37,568
     - 161,074
     - 80
     - 237,312.0
     - 46.8
     - 334.4
     - 87.0
     - 1,303.9
     - 8.6
   * - ``gmd_chan_ingest``
     - 9517fdc
     - 48,426
     - 69,660
     - 12
     - 9,327.4
     - 54.5
     - 719.7
     - 66.9
     - 1,045.9
     - 12.4
   * - ``gmd_min_tracker``
     - 9517fdc
     - 53,993
     - 76,835
     - 0
     - 9,187.9
     - 56.8
     - 1,284.9
     - 71.7
     - 1,712.6
     - 15.1
   * - ``gmd_cand_gen``
     - 9517fdc
     - 83,825
     - 125,589
     - 0
     - 14,896.8
     - 59.2
     - 835.0
     - 80.9
     - 1,498.4
     - 11.9
   * - ``gmd_gram_array``
     - 9517fdc
     - 144,964
     - 193,360
     - 0
     - 22,305.7
     - 54.1
     - 319.5
     - 80.7
     - 1,251.0
     - 12.4
   * - ``gmd_linear_det``
     - 4deed7b
     - 141,298
     - 178,554
     - 0
     - 21,581.2
     - 52.5
     - 1,608.2
     - 73.6
     - 1,808.0
     - 13.0
   * - ``gmd_drsd_front``
     - 9517fdc
     - 269,278
     - 424,522
     - 0
     - 50,884.1
     - 40.5
     - 459.6
     - 45.9
     - 1,320.0
     - 5.4
   * - ``gmd_perm_chol``
     - 9517fdc
     - 203,755
     - 344,348
     - 11
     - 43,873.6
     - 62.2
     - 831.3
     - 41.6
     - 1,493.1
     - 12.3
   * - ``gmd_sic_coef``
     - 9517fdc
     - 35,273
     - 60,980
     - 0
     - 6,855.8
     - 36.4
     - 1,667.0
     - 83.3
     - 1,828.0
     - 13.3
   * - ``gmd_sic_lane``
     - 9517fdc
     - 29,408
     - 48,458
     - 0
     - 5,357.2
     - 38.2
     - 1,295.2
     - 79.7
     - 1,704.0
     - 15.1
   * - ``gmd_demapper``
     - 9517fdc
     - 94,074
     - 123,064
     - 0
     - 16,008.0
     - 53.0
     - 732.8
     - 71.3
     - 1,483.2
     - 14.9
   * - ``gmd_ldl_core``
     - adad71b
     - 336,545
     - 441,739
     - 0
     - 57,823.5
     - 53.0
     - 276.9
     - 60.5
     - 1,282.0
     - 13.1
   * - ``gmd_inverter.small``
     - 3f82c8e
     - 811,347
     - 1,190,965
     - 24
     - 156,254.0
     - 55.4
     - 47.0
     - 43.4
     - 1,220.8
     - 16.4

These blocks covered every unit of the large build but the top level, with the SIC lane array as ``gmd_sic_coef`` and ``gmd_sic_lane`` and the inverter at the small build's size.
Blocks gives what is laid out now.

Before the timing changes, synthesis alone reported ideal-clock misses in ``gmd_demapper`` (191.1 ps) and ``gmd_ldl_core`` (142.0 ps).
The demapper of commit 9517fdc meets the ideal clock in the synthesis step of ``make pnr`` with 223.7 ps to spare, and the slow corner after layout with 732.8 ps.
In the layout from commit 3f82c8e, the latest path of ``gmd_inverter.small`` at the slow corner runs inside the input conversion, from ``u_front.u_norm_a.length_q[0]`` to ``u_front.u_norm_a.out_mant[9]``, with 47.0 ps to spare.
This is the least setup margin of all blocks.
The least hold slack, 16.4 ps at the fast corner, is in a delay line of the LDL^H core (``u_ldl.u_solve.u_v01_v3_delay`` to ``u_ldl.u_solve.u_v01_delay``).
Detailed routing of this block stopped twice when the router reached the address-space limit that we set for it (14 GiB, then 20 GiB with 4 threads), and the run was resumed from its global route with 2 threads, which peaked at 13.6 GB.
The equivalence check left the routed netlist undecided within a budget of 30 minutes on 3 threads, and a second run with 4 threads and a budget of 80 minutes, now the default of ``make pnr``, proved it equal to the RTL in 16 minutes, at a peak of 16.6 GB.
The earlier layout from commit 2a40248 passed with 14.4 ps of setup and 2.6 ps of hold slack.

``gmd_ldl_core`` of commit adad71b passes alone, with 276.9 ps of setup slack at the slow corner and 13.1 ps of hold slack at the fast one.
Its synthesis step in ``make pnr`` runs without the margin, and the layout estimate of synthesis met the clock with 264 ps to spare.
With three threads the flow took 17 minutes on a shared machine, at up to 5.3 GB of memory, and the equivalence proof passed after it.
The core of commit 4deed7b had passed with 110.5 ps of setup slack, on the product ``u_mul_gamma`` of the first elimination step, and 8.9 ps of hold slack.

In ``gmd_llr_assembler`` of commit 5e3df77 the RAM wrapper maps the buffer onto seven ``fakeregfile_128x64`` macros, where it used seven ``fakeregfile_64x64`` before.
As ``make pnr`` runs the other blocks, detailed routing of this block left 575 violations at the default 45 % utilization and 568 at 30 %.
They were shorts, metal spacing and end-of-line keep-out on M4 between signal nets and VSS or VDD.
In the run at 30 % they all lay at the pin edges of three of the seven macros.

The cause is in the new macro.
Its M4 supply straps start 0.048 um from the pin edge, against 0.096 um in ``fakeregfile_64x64``, so they end 0.024 um past the inner edge of the pins.
Where the router entered a pin with a via from M5, the M4 of the via was too small for the minimum area, and the patch that the router added ran inward into the straps.
A wider halo does not help, because it only spaces the macros: at 30 % with a 6 um halo the route left 876 violations.
Of the signal nets that the violations of that run name, nine in ten entered their macro pin with a via from M5.

``pnr/macro_pin_keepout.tcl`` runs after the power grid and places routing blockages over the height of the pins of each macro:

- on M5 from 0.06 um in front of the pin edge to 0.1 um inside it, where the macro's own M4 blockage begins
- on M3 over the same 0.06 um in front of the pin edge

Every pin is then entered on M4 from far enough out that the wire meets the minimum area without a patch.
With the hook the block routes with no violation at the default utilization, so its file no longer lowers it.
We ran it twice with two threads under a 12 GB limit of address space, and both runs gave the figures of the table.
Each took about 80 s for the layout and the equivalence proof, and the flow's steps used at most 0.6 GB of memory.
Synthesis was not run again, because its netlist of the same RTL was newer than every source.

Laid out from commit 745cd6b, ``gmd_inverter.small`` missed setup at the slow corner and hold at the fast corner.
Every net is routed, the router reports no DRC violation, and the equivalence check proved the routed netlist equal to its RTL.
``make pnr-report`` gives these figures, with the cells after synthesis from the synthesis log of the same run:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells after synthesis
     - 808,737
   * - cells after layout
     - 1,120,610
   * - macros
     - 24
   * - area (um2)
     - 151,238.0
   * - utilization (%)
     - 53.8
   * - setup slack WC (ps)
     - -59.6
   * - hold slack WC (ps)
     - 27.5
   * - setup slack BC (ps)
     - 1,131.9
   * - hold slack BC (ps)
     - -6.0

The worst path of each miss, from the final report of the flow:

.. list-table::
   :header-rows: 1

   * - check
     - corner
     - startpoint
     - endpoint
     - slack (ps)
   * - setup
     - WC
     - input ``chol.rot[0]``
     - ``rots_in[825]`` of ``gmd_inverter``
     - -59.6
   * - hold
     - BC
     - ``g_single.u_single.tags[7][0]``
     - ``g_single.u_single.tags[8][0]``
     - -6.0

The setup path starts at the 700 ps input delay and passes 67 hold buffers, which take 2,206 ps at the slow corner.
Hold repair put them on the port's net, which selects the rotation that ``rots_in`` writes, because the port's 50 ps minimum input delay was referred to the ideal clock edge, while the clock reached the registers at the fast corner about 370 ps after the clock pin.
The hold miss is one step of the tag delay line in ``gmd_inv_single``, where the routed wires took more than the 20 ps repair margin.
We kept the clock and the pass marks and changed the RTL instead.
Every input bit that the inverter uses, other than the clock and the reset, now drives a single register pin, so the hold buffers on an input net delay only that register, and the rotations are written from registered per-rotation enables.
The tag delay line is repaired with the 35 ps hold margin of the block's own file.

Release 1.0 (commit 434b84b) adds the noise-enhancement flag to the inverter, with a pipe of P's diagonal, and the split rounding of the LDL^H elimination.
We laid ``gmd_inverter.small`` out from it twice, and both layouts miss setup at the slow corner on the reset input.
Synthesis gave 831,156 cells, and the layout estimate met 2.78 ns with 201 ps to spare.
Every net is routed, the router reports no DRC violation, and the equivalence check proved the routed netlist equal to its RTL in both.

.. list-table::
   :header-rows: 1

   * - layout
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - equivalence
   * - first, as ``make pnr`` runs the other blocks
     - -21.5
     - 53.6
     - 1,093.5
     - 16.6
     - proved
   * - second, hold repair keeping 60 ps of setup slack aside (``HOLD_REPAIR_SETUP_MARGIN`` in the block's file)
     - -6.3
     - 55.5
     - 1,107.5
     - 15.6
     - proved

In both the failing path runs from ``rst_n``, with its 700 ps input delay, through a chain of hold buffers into ``u_front.valid_q``, and no register-to-register path misses.
Hold repair padded the reset net for the same reason as the rotation input of commit 745cd6b above: its 50 ps minimum input delay was referred to the ideal clock edge, while the clock reached the registers several hundred picoseconds after the clock pin at the fast corner.
The second layout's repair found 36,378 hold misses and inserted 73,252 buffers, and keeping setup slack aside during that repair did not keep it after routing.
The flow took 40 minutes with three threads, at up to 11.9 GB of memory.
The cure that worked for the data inputs, a single register behind each input pin, applies to ``rst_n`` too, at the cost of a cycle of reset latency inside the unit, and the inverter now has it (Inverter unit by unit).
The table above keeps the passing layout of commit 3f82c8e, whose RTL precedes these two changes.

Hold repair costs area.
In ``gmd_perm_chol``, 129,272 hold buffers take 11,520 um2 of the 43,874 um2, and in ``gmd_drsd_front`` 133,776 take 12,116 um2 of the 50,884 um2.
These are the instances that hold repair named in the routed netlist of ``make pnr``, at their slow-corner Liberty areas.
In an earlier layout of ``gmd_state_mem`` with the same figures, repair buffers took 6,942 um2.
The counts hold the buffers of short register-to-register paths against the 50 ps uncertainty and those of input paths against the ideal clock edge to which these layouts referred the port delays, and we did not count the two apart.

Layouts with a priori input
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The retained chains, the prior stream, DRSD with priors and the MMSE path with priors changed job control, the sequencer, the assembler, the linear detector, the inverter and the DRSD units, and added the soft-symbol unit.
We laid out the changed blocks again with ``make pnr PNR_BLOCKS=<block>``, one or two at a time with two threads each and a 12 GB address-space limit, on a machine shared with other jobs.
The DRSD units of commit c4b6d9b are equal, file for file and with the same packages, to those of commit 909bcd3, which holds the MMSE path with priors.
The linear detector, which now contains the soft-symbol unit, was laid out at the small build's size, and the soft-symbol unit whole at the large build's (Blocks).
The linear detector's row comes from commit 6aa2fe5, which moves its residual variance and SINR stages into ``gmd_lindet_sinr`` with the same arithmetic and latency, laid out with ``make pnr PNR_BLOCKS=gmd_linear_det.small PNR_CORES=3``.
Synthesis gave the same 150,086 cells as the layout from commit 909bcd3. The placement differs, and the slow corner's setup slack rose from 47.7 ps to 63.7 ps while the fast corner's hold slack fell from 13.8 ps to 10.4 ps.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
   * - ``gmd_job_ctrl``
     - 909bcd3
     - 11,280
     - 18,108
     - 2,122.7
     - 60.9
     - 702.9
     - 75.3
     - 1,031.9
     - 18.7
   * - ``gmd_det_seq``
     - 909bcd3
     - 25,740
     - 51,858
     - 5,249.6
     - 7.8
     - 374.3
     - 50.0
     - 886.0
     - 15.6
   * - ``gmd_soft_sym``
     - 909bcd3
     - 138,045
     - 169,058
     - 21,471.8
     - 50.8
     - 487.7
     - 78.6
     - 1,607.8
     - 14.1
   * - ``gmd_linear_det.small``
     - 6aa2fe5
     - 150,086
     - 223,130
     - 28,519.9
     - 57.6
     - 63.7
     - 77.0
     - 1,459.3
     - 10.4
   * - ``gmd_min_tracker``
     - c4b6d9b
     - 61,771
     - 87,597
     - 10,492.3
     - 56.6
     - 1,251.3
     - 84.0
     - 1,705.0
     - 14.8
   * - ``gmd_cand_gen``
     - c4b6d9b
     - 89,376
     - 140,650
     - 16,630.1
     - 61.6
     - 857.9
     - 82.7
     - 1,511.1
     - 16.1
   * - ``gmd_drsd_front``
     - c4b6d9b
     - 284,753
     - 463,916
     - 55,338.1
     - 41.6
     - 281.2
     - 55.7
     - 1,260.1
     - 5.5
   * - ``gmd_sic_coef``
     - c4b6d9b
     - 93,809
     - 152,356
     - 17,661.3
     - 34.4
     - 323.6
     - 69.8
     - 1,248.7
     - 8.1
   * - ``gmd_sic_lane``
     - c4b6d9b
     - 33,194
     - 58,624
     - 6,367.7
     - 20.1
     - 1,262.2
     - 75.2
     - 1,695.2
     - 11.7

None of these blocks has a macro.
Every one has every net routed, no DRC violation after detailed routing, and a routed netlist that the equivalence check proved equal to its RTL.
``gmd_sic_lane`` has 7,467 ports with the prior terms, and pin placement at its earlier 28 % utilization asked for a die edge of 717 um where the core gave 520 um, so ``pnr/blocks/gmd_sic_lane.mk`` sets 14 %.
``gmd_linear_det.small`` keeps the least setup margin, 63.7 ps at the slow corner.

``gmd_llr_assembler`` with its 128-beat buffer was laid out again as well, with a hook for its new register file macros, and its row and the note on it are in the table of the previous section.
``gmd_inverter.small`` synthesizes to 840,938 cells with the coupling terms, and its layout, which took 40 minutes and up to 11.9 GB before and stopped twice at the address-space limit, was not run again.

The state memory, the Gram array and the demapper were not laid out again then, and their current rows are those of "Layouts with port delays on a register clock pin" (Blocks).
The ingest, the Cholesky unit and the LDL^H core changed later and were laid out again in the sections below.

Inverter unit by unit
~~~~~~~~~~~~~~~~~~~~~

The small build's inverter has 840,938 cells after synthesis with the coupling terms, and its earlier layouts needed up to 13.6 GB, so we now lay the inverter out unit by unit.
``make pnr`` takes the units of the inverter whose RTL changed since release 1.0 (commit 434b84b), as ``git diff 434b84b -- rtl/units/inverter`` lists them, as blocks of their own:

- the coupling unit ``gmd_inv_cpl``, the post-processing ``gmd_inv_post`` and the MMSE word packer ``gmd_inv_pack``,
- the row normalization ``gmd_inv_gnorm`` and the filtered noise unit ``gmd_inv_gnoise`` that it contains,
- the LDL^H core ``gmd_ldl_core``, whose ``gmd_ldl_vdv`` changed,
- the small build's single-block schedule ``gmd_inv_single.small``, with its block multiplier and delay lines,
- the row delay line ``gmd_inv_hline``, which keeps each antenna's noise variance with the rows since the filtered noise is formed from it.

The block multiplier ``gmd_cmat_mul`` and the front end ``gmd_inv_front`` did not change since release 1.0, but they had only been laid out inside ``gmd_inverter.small`` of commit 3f82c8e, so they are laid out as blocks of their own as well.
The channel ingest, which now sends each antenna's floored variance with the rows, is laid out again from the same commit.
The large build's schedule ``gmd_inv_block`` changed as well, but with both block multipliers it has about as many cells as the small build's whole inverter (850,314 after synthesis on commit bf12259), so it is not laid out. ``gmd_inv_single.small`` holds the same kind of logic at the small build's size.
The inverter's own module ``gmd_inverter``, with the schedule phase, the input and reset registers and the DRSD word path around these units, is not laid out alone.
``gmd_inverter.small`` leaves ``PNR_BLOCKS``, and its row above stays as the record of commit 3f82c8e.

The inverter's ``rst_n`` is now registered at its boundary (Block Hermitian inverter, "Input registers"), so in the whole unit the reset pin drives one register and no reset path runs through the hold buffers of the pin.
A unit laid out alone takes its reset from a pin, which hold repair padded against the ideal clock edge in the layouts below, and none of them misses on it.

We ran the blocks one or two at a time with three threads each (``PNR_CORES=3``), each from a copy of the sources of its commit.
The rows of commit b03a46b are the integrated RTL with the filtered noise from each antenna's variance, and they replace the earlier rows of ``gmd_inv_gnorm``, ``gmd_inv_gnoise`` and ``gmd_inv_single.small`` from e7fc5b0, whose filtered noise was formed otherwise.
The RTL of ``gmd_ldl_core``, ``gmd_inv_cpl``, ``gmd_inv_post`` and ``gmd_inv_pack`` is the same in b03a46b as in the commits of their rows.
Every block has every net routed, no DRC violation after detailed routing, and a routed netlist that the equivalence check proved equal to its RTL.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
   * - ``gmd_ldl_core``
     - 79f59c0
     - 334,094
     - 440,554
     - 57,781.4
     - 53.1
     - 131.8
     - 64.3
     - 1,209.2
     - 10.8
     - proved
   * - ``gmd_inv_cpl``
     - e7fc5b0
     - 53,279
     - 69,425
     - 8,271.4
     - 53.1
     - 1,009.7
     - 87.4
     - 1,577.1
     - 12.7
     - proved
   * - ``gmd_inv_post``
     - e7fc5b0
     - 55,079
     - 78,469
     - 9,630.6
     - 56.3
     - 742.1
     - 87.2
     - 1,433.4
     - 16.9
     - proved
   * - ``gmd_inv_pack``
     - 80bebaa
     - 1,501
     - 5,284
     - 390.0
     - 7.9
     - 962.8
     - 50.0
     - 1,137.1
     - 50.0
     - proved
   * - ``gmd_inv_gnorm``
     - b03a46b
     - 171,798
     - 231,346
     - 29,199.2
     - 53.8
     - 251.3
     - 51.9
     - 1,189.4
     - 5.2
     - proved
   * - ``gmd_inv_gnoise``
     - b03a46b
     - 134,837
     - 174,467
     - 22,603.2
     - 52.4
     - 220.6
     - 80.9
     - 1,186.0
     - 12.7
     - proved
   * - ``gmd_inv_single.small``
     - b03a46b
     - 644,088
     - 823,413
     - 98,202.5
     - 52.1
     - 385.0
     - 76.8
     - 923.5
     - 16.8
     - proved
   * - ``gmd_inv_hline``
     - b03a46b
     - 16,932
     - 39,786
     - 9,016.1
     - 55.4
     - 1,228.7
     - 29.0
     - 1,637.6
     - 14.2
     - proved
   * - ``gmd_cmat_mul``
     - b03a46b
     - 518,703
     - 648,207
     - 80,879.6
     - 50.9
     - 1,094.7
     - 61.5
     - 1,636.4
     - 10.4
     - proved
   * - ``gmd_inv_front``
     - b03a46b
     - 65,227
     - 108,771
     - 11,856.6
     - 65.7
     - 1,321.0
     - 96.6
     - 1,717.6
     - 18.6
     - proved
   * - ``gmd_chan_ingest``
     - b03a46b
     - 50,428
     - 73,723
     - 10,698.0
     - 54.2
     - 829.6
     - 48.1
     - 1,148.4
     - 14.3
     - proved

The LDL^H core and the packer have the same RTL in e7fc5b0, file for file and with the same packages.
Commit 570a22c merges later edits of the inverter's files that change their formatting and comments only, so every row of the table stands for its logic as well.
``gmd_inv_pack`` has no registers and 3,018 ports, and at the default utilization pin placement asked for a die perimeter of 290 um where the core gave 89 um, so ``pnr/blocks/gmd_inv_pack.mk`` spreads it to 3 %.
Because it has no clock, the equivalence job names none, and its hold figures are the 50 ps of the port constraints.
The core's least setup margin, 131.8 ps at the slow corner, is less than the 276.9 ps of its layout from adad71b, and its least hold slack is 10.8 ps at the fast corner.
The core's flow took 44 minutes with three threads on a loaded machine, at up to 5.3 GB of memory, and each of the smaller blocks took under 5 minutes.

The first layout of ``gmd_inv_single.small``, at the default hold margin of 20 ps, routed every net with no DRC violation and met setup at both corners (435.6 ps at WC, 917.3 ps at BC), but missed hold at the fast corner by 4.4 ps.
The path runs from the read register ``u_a_inv_delay.u_ram.rdata[117]`` of the A^-1 delay line into the operand register ``u_mul.a_q[109]`` of the block multiplier, whose clock the routed tree delayed more than the launch's.
We stopped its equivalence check with the failed layout.
The second layout, with the 35 ps margin of ``pnr/blocks/gmd_inv_single.small.mk``, passes.
Its flow took 13 minutes with three threads, at up to 8.0 GB of memory, and the equivalence proof about 8 minutes.
From b03a46b it passes with the same margin, in 20 minutes for the whole run at up to 8.1 GB.

The first layout of ``gmd_inv_hline`` left 1,908 DRC violations after detailed routing, 1,828 of them on M4 against the power rails at its 18 ``fakeregfile_128x64`` macros, the fault that the LLR assembler showed.
``pnr/blocks/gmd_inv_hline.mk`` turns on the same macro pin hook, and the second layout passes.
``gmd_cmat_mul`` took 18 minutes at up to 8.3 GB and ``gmd_inv_gnorm`` 12 minutes at up to 3.0 GB.
The least hold slack of these rows is 5.2 ps, of ``gmd_inv_gnorm`` at the fast corner.
The channel ingest now maps to 9 macros, where its row of 9517fdc has 12, because the wrapper tiles its row buffer, which now carries the noise variance, with 9 ``fakeregfile_64x64`` in place of 12 ``fakeregfile_32x46`` (microarchitecture, "RAM macros", and the synthesis logs of the layouts below).
A layout of the first ``gmd_inv_single.small`` run from b03a46b stopped in synthesis when the disk filled, and it counts as no attempt.

Layouts with pair mode
~~~~~~~~~~~~~~~~~~~~~~

DRSD pair mode changed job control, the sequencer, the permuted Cholesky unit, the DRSD front end, the candidate generator, the SIC lanes and their coefficient tables, the minimum tracker and the ingest, and added a pair bit to the tag that the assembler receives but does not use.
We laid these blocks out again with ``make pnr PNR_BLOCKS=<block> PNR_CORES=2`` at the default margin of 0.92, one or two at a time, each under a cap of 4 to 6.5 GB on the resident memory of its process tree (``dv/common/memcap.py``), on a machine shared with other jobs.
Main was merged before every run.
Commit 90466e3 is the first integration of pair mode, and the later commits merged before these runs (up to c5dd820) changed no file under ``rtl/``, ``syn/``, ``pnr/`` or ``tools/``, so every row is given for 90466e3.
Every block passed at its first attempt, with every net routed, no DRC violation after detailed routing, and a routed netlist that the equivalence check proved equal to its RTL.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
   * - ``gmd_perm_chol``
     - 90466e3
     - 202,660
     - 338,228
     - 11
     - 43,336.2
     - 61.7
     - 909.1
     - 32.7
     - 1,515.3
     - 10.9
     - proved
   * - ``gmd_sic_lane``
     - 90466e3
     - 33,414
     - 60,644
     - 0
     - 6,569.4
     - 20.6
     - 1,249.6
     - 73.2
     - 1,681.4
     - 11.4
     - proved
   * - ``gmd_sic_coef``
     - 90466e3
     - 93,266
     - 153,708
     - 0
     - 17,668.3
     - 34.5
     - 434.9
     - 67.3
     - 1,320.4
     - 9.1
     - proved
   * - ``gmd_min_tracker``
     - 90466e3
     - 122,573
     - 166,628
     - 0
     - 20,074.7
     - 54.7
     - 1,124.6
     - 78.4
     - 1,665.1
     - 11.7
     - proved
   * - ``gmd_drsd_front``
     - 90466e3
     - 292,650
     - 465,015
     - 0
     - 55,638.0
     - 40.9
     - 480.5
     - 64.1
     - 1,337.6
     - 7.1
     - proved
   * - ``gmd_det_seq``
     - 90466e3
     - 25,762
     - 53,870
     - 0
     - 5,417.8
     - 8.1
     - 484.9
     - 50.0
     - 939.9
     - 13.1
     - proved
   * - ``gmd_job_ctrl``
     - 90466e3
     - 12,149
     - 19,541
     - 0
     - 2,276.4
     - 60.0
     - 896.0
     - 81.8
     - 1,122.2
     - 18.5
     - proved
   * - ``gmd_chan_ingest``
     - 90466e3
     - 51,014
     - 71,690
     - 9
     - 10,554.7
     - 52.9
     - 900.1
     - 45.3
     - 1,146.7
     - 9.5
     - proved
   * - ``gmd_llr_assembler``
     - 90466e3
     - 17,910
     - 33,534
     - 7
     - 5,821.7
     - 57.3
     - 1,236.2
     - 85.1
     - 1,283.2
     - 12.6
     - proved

The minimum tracker doubled with pair mode, from 61,771 to 122,573 cells after synthesis and from 10,492 to 20,075 um2 after layout (rows of commit c4b6d9b above).
The area of every other block changed by at most 7.2 %, the most in job control (2,123 um2 to 2,276 um2 against the row of commit 909bcd3).
The least setup slack, 434.9 ps at the slow corner, is that of ``gmd_sic_coef``, on a path from the input ``in_rot[1042]`` into a partial product register of ``g_layer[3]``.
The least hold slack, 7.1 ps at the fast corner, is that of ``gmd_drsd_front``, between two stages of the carried factor (``u_rot.carry_q[1][175]`` to ``u_rot.carry_q[2][175]``).
The front end took 25 minutes for the whole run at up to 4.8 GB, the minimum tracker 20 minutes at up to 2.4 GB and the Cholesky unit 18 minutes at up to 3.4 GB, and every other block took under 10 minutes.

The candidate generator of 90466e3 does not synthesize, because its pair path keeps the rotation ring in an inferred memory of 8,784 bits, above the 4,096 bits that synthesis takes in flops.
Commit 20ed7d9 puts that ring on register file macros and shortens the pair latency to 18 cycles.
It also changes ``CAND_PAIR_LATENCY`` in ``gmd_drsd_pkg``, which only ``gmd_cand_pair`` reads, so the rows above stand for the other blocks of that commit as well.
We laid out ``gmd_cand_gen`` from our merge of that commit (1025402, the same RTL as 20ed7d9) in the same way, and it passes at the first attempt.
Its 164,792 cells after synthesis are within what one layout takes, so it was laid out whole, and its 26 ``fakeregfile_32x46`` macros needed no hook.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
   * - ``gmd_cand_gen``
     - 20ed7d9
     - 164,792
     - 264,767
     - 26
     - 34,230.5
     - 59.4
     - 56.2
     - 79.7
     - 1,107.5
     - 12.1
     - proved

Its area after layout is twice that of its row of commit c4b6d9b (16,630 um2), and its setup margin at the slow corner is the least of the pair mode rows.
The latest path starts at the input ``rot.rot[794]``, the imaginary part of z for soft stream b, which the first stage of ``u_pair.u_near_b`` multiplies by 7 with no register between the pin and the adder (``z7_q_q``).
Hold repair put 20 buffers in that input's path, which take 572 ps at the slow corner, because the pin's 50 ps minimum input delay was referred to the ideal clock edge in that layout.
The small inverter of commit 745cd6b missed setup on its rotation input for the same reason (above), and a register behind each input pin mended it there.
The whole run, with synthesis and the equivalence proof, took 13.5 minutes with two threads at up to 3.5 GB, and the proof compared the 26 macros at their pins.

Commit 9e7d367 orders the one-stream cells of the candidate generator by level weights instead of squared offsets (synthesis section of the microarchitecture), and we laid the unit out again from it with ``make pnr PNR_BLOCKS=gmd_cand_gen``.
The first layout missed setup at the slow corner by 9.3 ps, on a path from the input ``rot.rot[767]``, a bit of z_3, through 12 hold buffers of 307 ps into the 7 z adder of the pair engine (``u_pair.u_near_b.z7_i_q[29]``), the path that set the least slack of 20ed7d9 as well.
Its equivalence check was stopped before a verdict, because the second layout replaced it.
For the second layout the block's own file keeps 60 ps of setup slack aside during hold repair (``HOLD_REPAIR_SETUP_MARGIN``), as for the small inverter above.
Placement and the clock tree of the two layouts are the same, so the margin alone moved the slack to +57.1 ps.
The second layout passes at both corners, with every net routed, no DRC violation and the routed netlist proved equal to the RTL.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
   * - ``gmd_cand_gen``, first layout
     - 9e7d367
     - 143,821
     - 234,113
     - 26
     - 30,668.1
     - 59.9
     - -9.3
     - 52.2
     - 1,084.9
     - 7.2
     - not finished
   * - ``gmd_cand_gen``, hold repair keeping 60 ps of setup slack aside
     - 9e7d367
     - 143,821
     - 232,991
     - 26
     - 30,546.5
     - 59.6
     - 57.1
     - 50.8
     - 1,112.9
     - 4.0
     - proved

The area after layout is 10.8 % below that of 20ed7d9 (34,230.5 um2).
Its worst setup path at the slow corner is still the 7 z adder of the pair engine behind the hold buffers of a pin of z_3 (``rot.rot[794]`` to ``u_pair.u_near_b.z7_q_q[29]``), and its 4.0 ps of hold slack at the fast corner is the least of the pair mode rows.
The second run took 10 minutes with three threads, synthesis reused, and its largest process peaked at 3.2 GB.

The flow keeps the database of every step in ``build/pnr/<block>/results``.
The ten layouts of this section left 30 GB there (5.5 GB for ``gmd_cand_gen`` alone), and the shared disk ran full while they were kept. We then deleted the databases, layouts and parasitics and kept the logs and reports.

The reports behind the three rows of ``gmd_chan_ingest`` (commits 9517fdc, b03a46b and 90466e3) were no longer on the machine, and no log excerpt covers them, so we laid the block out again from a copy of each commit, one at a time.
The copy of 9517fdc ran the per-block step of ``make pnr`` alone without a margin, as the layouts of its table were made, and the other two ran ``make pnr PNR_BLOCKS=gmd_chan_ingest`` with the thread counts of their sections.
Each layout gave the cells after synthesis and every figure of its row to the last digit, and the equivalence check proved each routed netlist equal to its RTL.
Each run took under 4 minutes at up to 1.0 GB.

Layouts with port delays on a register clock pin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These layouts refer every port delay to the clock pin of one of the block's own registers (Constraints).
A neighbouring unit on the same clock launches and captures on its own branch of the clock tree, about one insertion delay after the clock pin, as the block's registers do.
A port delay taken from the ideal clock edge would give each input that delay as spare setup time, take it from each output, and make hold repair pad every input path by it.
With the reference pin the neighbour's clock arrives where the block's own registers see theirs, at each corner.

We laid out the 25 blocks of ``PNR_BLOCKS`` from the RTL of commit 59257f7 with ``make pnr PNR_BLOCKS=<block> PNR_CORES=3``, two at a time and the longest first, each under a 12 GB address-space limit (``ulimit -v 12000000``), on a machine shared with other jobs.
``gmd_linear_det.small`` ran alone before the others.
The 25 blocks of the table pass, with every net routed, no DRC violation after detailed routing, no negative slack at either corner and a routed netlist that the equivalence check proved equal to its RTL.
The last two columns give the clock's arrival at the reference pin, late and early, from path reports of the routed block with its extracted parasitics.
In every block the constraints written by each step named the same reference pin as the first step's.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
     - reference pin arrival WC, late / early (ps)
     - reference pin arrival BC, late / early (ps)
   * - ``gmd_det_seq``
     - 59257f7
     - 25,762
     - 41,363
     - 0
     - 4,260.3
     - 6.4
     - 1,158.0
     - 28.1
     - 1,239.0
     - 10.5
     - proved
     - 281.1 / 259.2
     - 170.4 / 157.0
   * - ``gmd_job_ctrl``
     - 59257f7
     - 12,149
     - 18,466
     - 0
     - 2,194.7
     - 57.8
     - 958.2
     - 43.8
     - 1,149.8
     - 18.5
     - proved
     - 137.7 / 127.6
     - 79.4 / 74.3
   * - ``gmd_llr_assembler``
     - 59257f7
     - 17,910
     - 30,489
     - 7
     - 5,520.8
     - 54.3
     - 1,215.5
     - 49.7
     - 1,271.2
     - 15.5
     - proved
     - 188.4 / 169.0
     - 108.9 / 98.2
   * - ``gmd_chan_ingest``
     - 59257f7
     - 50,716
     - 66,673
     - 9
     - 10,045.9
     - 50.7
     - 1,180.9
     - 41.4
     - 1,257.7
     - 13.8
     - proved
     - 274.1 / 249.2
     - 156.8 / 143.2
   * - ``gmd_min_tracker``
     - 59257f7
     - 122,573
     - 158,360
     - 0
     - 19,080.7
     - 52.0
     - 1,153.1
     - 29.5
     - 1,853.9
     - 19.5
     - proved
     - 253.8 / 233.7
     - 152.7 / 140.8
   * - ``gmd_cand_gen``
     - 59257f7
     - 143,821
     - 214,486
     - 26
     - 28,743.5
     - 56.1
     - 318.0
     - 42.8
     - 1,194.9
     - 5.8
     - proved
     - 346.6 / 323.3
     - 199.2 / 185.9
   * - ``gmd_gram_array``
     - 59257f7
     - 148,508
     - 168,905
     - 0
     - 20,192.8
     - 48.0
     - 906.2
     - 39.0
     - 1,476.2
     - 16.9
     - proved
     - 282.8 / 262.1
     - 171.6 / 159.1
   * - ``gmd_soft_sym``
     - 59257f7
     - 138,012
     - 163,889
     - 0
     - 20,980.4
     - 49.7
     - 500.3
     - 50.2
     - 1,643.6
     - 13.9
     - proved
     - 265.3 / 249.8
     - 154.1 / 146.1
   * - ``gmd_linear_det.small``
     - 59257f7
     - 150,082
     - 214,805
     - 0
     - 27,792.3
     - 56.0
     - 54.7
     - 49.3
     - 1,455.9
     - 13.1
     - proved
     - 304.5 / 276.4
     - 178.1 / 161.6
   * - ``gmd_drsd_front``
     - 59257f7
     - 292,650
     - 432,625
     - 0
     - 52,279.5
     - 38.4
     - 1,354.1
     - 25.1
     - 1,708.2
     - 5.8
     - proved
     - 371.7 / 344.9
     - 227.9 / 211.0
   * - ``gmd_perm_chol``
     - 59257f7
     - 202,660
     - 326,257
     - 11
     - 42,146.2
     - 60.0
     - 1,466.2
     - 27.7
     - 1,746.6
     - 10.9
     - proved
     - 329.8 / 305.6
     - 193.3 / 179.2
   * - ``gmd_sic_coef``
     - 59257f7
     - 93,266
     - 134,408
     - 0
     - 15,931.4
     - 31.1
     - 1,181.1
     - 16.5
     - 1,608.0
     - 6.3
     - proved
     - 298.4 / 275.5
     - 181.4 / 167.1
   * - ``gmd_sic_lane``
     - 59257f7
     - 33,414
     - 50,335
     - 0
     - 5,590.1
     - 17.5
     - 1,295.9
     - 5.5
     - 1,679.1
     - 3.9
     - proved
     - 209.0 / 189.8
     - 124.2 / 113.6
   * - ``gmd_demapper``
     - 59257f7
     - 94,530
     - 118,797
     - 0
     - 15,596.2
     - 51.6
     - 769.7
     - 42.2
     - 1,638.7
     - 14.5
     - proved
     - 238.2 / 216.3
     - 143.1 / 129.8
   * - ``gmd_ldl_core``
     - 59257f7
     - 335,846
     - 431,650
     - 0
     - 57,092.2
     - 52.2
     - 225.5
     - 26.7
     - 1,454.2
     - 8.0
     - proved
     - 397.1 / 379.0
     - 235.9 / 225.1
   * - ``gmd_inv_cpl``
     - 59257f7
     - 53,399
     - 65,469
     - 0
     - 7,843.2
     - 50.8
     - 1,469.3
     - 47.6
     - 1,739.6
     - 12.6
     - proved
     - 191.7 / 174.5
     - 114.5 / 104.1
   * - ``gmd_inv_post``
     - 59257f7
     - 55,098
     - 71,468
     - 0
     - 8,986.4
     - 52.4
     - 1,098.3
     - 47.6
     - 1,574.3
     - 14.9
     - proved
     - 215.3 / 197.0
     - 131.5 / 120.3
   * - ``gmd_inv_gnorm``
     - 59257f7
     - 171,798
     - 210,820
     - 0
     - 27,232.2
     - 50.2
     - 259.3
     - 16.0
     - 1,308.5
     - 9.5
     - proved
     - 296.3 / 271.4
     - 181.1 / 164.7
   * - ``gmd_inv_gnoise``
     - 59257f7
     - 134,837
     - 158,764
     - 0
     - 21,144.2
     - 49.0
     - 360.6
     - 3.9
     - 1,222.1
     - 4.5
     - proved
     - 256.8 / 233.8
     - 156.6 / 142.0
   * - ``gmd_cmat_mul``
     - 59257f7
     - 518,703
     - 607,676
     - 0
     - 77,089.5
     - 48.5
     - 1,274.9
     - 6.2
     - 1,780.6
     - 6.8
     - proved
     - 414.2 / 390.4
     - 253.9 / 238.5
   * - ``gmd_inv_front``
     - 59257f7
     - 64,422
     - 86,322
     - 0
     - 9,645.4
     - 53.7
     - 1,464.6
     - 28.7
     - 1,760.7
     - 12.1
     - proved
     - 226.6 / 206.1
     - 133.7 / 121.6
   * - ``gmd_inv_hline``
     - 59257f7
     - 16,888
     - 30,836
     - 18
     - 8,281.3
     - 50.9
     - 1,471.8
     - 32.4
     - 1,740.1
     - 16.7
     - proved
     - 327.1 / 302.8
     - 183.8 / 170.8
   * - ``gmd_inv_pack``
     - 59257f7
     - 1,377
     - 5,219
     - 0
     - 380.0
     - 6.9
     - 932.9
     - 50.0
     - 1,134.8
     - 50.0
     - proved
     - none
     - none
   * - ``gmd_state_mem``
     - 59257f7
     - 39,153
     - 144,122
     - 80
     - 234,164.0
     - 46.1
     - 578.5
     - 26.4
     - 1,243.8
     - 3.5
     - proved
     - not read
     - not read
   * - ``gmd_inv_single.small``
     - 59257f7
     - 638,391
     - 764,916
     - 0
     - 93,351.4
     - 49.6
     - 1,012.2
     - 31.8
     - 1,150.9
     - 19.1
     - proved
     - not read
     - not read

The first two layouts of ``gmd_inv_single.small`` stopped in detailed routing when the router ran out of the 12 GB address-space limit of those runs, at the default 45 % utilization and at 55 %, with no negative slack after global routing. Laid out again at 45 % under a 23 GB limit, it passes (row above), and its file keeps its default utilization. Its reference pin's arrival was not read from the reports.

The first layout of ``gmd_state_mem`` stopped at the start of detailed routing, because the router could not reserve the address space for the routing grid of its 507,545 um2 core within the 12 GB limit of these runs (global routing left 377.8 ps of setup and 20.0 ps of hold slack). Laid out again under a 23 GB limit, as its earlier layouts needed, it passes (row above). Its reference pin's arrival was not read from the reports.

``gmd_inv_pack`` has no registers, and the first reading of the constraints, before they kept such a block's port delays on the ideal edge, stopped its flow at the first step. Synthesis now gives it 1,377 cells, and at its earlier 3 % utilization pin placement asked for a die perimeter of 289.7 um where the core gave 287.8 um, so ``pnr/blocks/gmd_inv_pack.mk`` now sets 2.5 %, and the block passes (row above).

The first layout of ``gmd_min_tracker`` missed hold at the slow corner by 1.0 ps (setup 1,157.9 ps, hold 4.0 ps at the fast corner, every net routed, no DRC violation, proved equal).
The failing path runs from the input ``metric.prior[26]`` through its input buffer into ``prior_q[26]``, and routed wires took 21 ps of hold slack from it after the repair had left it 20 ps above zero.
``pnr/blocks/gmd_min_tracker.mk`` now sets a 35 ps hold margin, and the second layout passes (row above).
The equivalence proof of ``gmd_soft_sym`` was cut short when the shared disk filled with the step databases of these layouts, and the equivalence step of ``make pnr``, run again alone on the same routed netlist, proved it equal.
Twelve other runs stopped at their start for the same reason, counted as no attempt, and ran again after the databases were deleted.

Hold repair still inserts many buffers, almost all on register-to-register paths, from 5,035 in ``gmd_sic_lane`` to 116,178 in ``gmd_drsd_front`` (repair logs, equal to the hold buffers of each routed netlist).
No input has more than five hold buffers between its pin and its first logic cell, and ``rst_n`` at most four.
The least hold slack, 3.9 ps, is on input paths: ``in_vars[221]`` of ``gmd_inv_gnoise`` at the slow corner and ``in_z[60]`` of ``gmd_sic_lane`` at the fast corner.
The least setup slack, 54.7 ps at the slow corner, is that of ``gmd_linear_det.small``, between two registers of its SINR stages (``u_sinr.cv_quad[1][2][0]`` to ``u_sinr.cv_pair[1][1][37]``).
The latest path of ``gmd_cand_gen`` still runs from ``rot.rot[793]`` into the 7 z adder of the pair engine, now through three hold buffers and with 318.0 ps to spare, and its file still keeps 60 ps of setup slack aside during hold repair.
Each run took between 1.3 and 16.7 minutes for synthesis, layout and the equivalence proof, and its largest process peaked at 8.1 GB (``gmd_cmat_mul``).

Layouts with the filtered noise on the bias scale
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The filtered noise unit ``gmd_inv_gnoise`` now passes N_k on without a clamp, with a 12-bit exponent (``gnoise_t``), through ``gmd_inv_gnorm`` to the packer ``gmd_inv_pack``, which scales it by the stream's bias exponent and clamps it into the state's ``noise`` field (Block Hermitian inverter, "Coupling terms and filtered noise").
The linear detector's SINR block forms V'' as a float sum of the interference and noise terms on that scale, and takes the bias exponent from an earlier stage of the unit's delay line (Linear detector, "SINR").
We laid the four blocks out from commit f61585a with ``make pnr PNR_BLOCKS=<block> PNR_CORES=3`` under a 12 GB address-space limit, with the constraints and flow unchanged, on a machine shared with other jobs.
``gmd_linear_det.small`` ran alone first, then ``gmd_inv_gnorm`` beside ``gmd_inv_gnoise``, then ``gmd_inv_pack``.

All four pass at the first attempt, with every net routed, no DRC violation after detailed routing, no negative slack at either corner and a routed netlist that the equivalence check proved equal to its RTL.
The last two columns give the clock's arrival at the reference pin, late and early, from the path reports of the worst input paths at each corner, in the routed block with its extracted parasitics.
In each block with registers the constraints written by each step named the same reference pin as the first step's.

.. list-table::
   :header-rows: 1

   * - block
     - RTL commit
     - cells after synthesis
     - cells after layout
     - macros
     - area (um2)
     - utilization (%)
     - setup slack WC (ps)
     - hold slack WC (ps)
     - setup slack BC (ps)
     - hold slack BC (ps)
     - equivalence
     - reference pin arrival WC, late / early (ps)
     - reference pin arrival BC, late / early (ps)
   * - ``gmd_linear_det.small``
     - f61585a
     - 149,373
     - 213,355
     - 0
     - 27,636.7
     - 55.9
     - 49.7
     - 29.9
     - 1,462.0
     - 11.5
     - proved
     - 262.4 / 240.6
     - 154.9 / 142.7
   * - ``gmd_inv_gnorm``
     - f61585a
     - 171,018
     - 209,885
     - 0
     - 27,201.9
     - 50.3
     - 274.9
     - 28.4
     - 1,239.0
     - 11.9
     - proved
     - 299.0 / 276.0
     - 173.4 / 159.7
   * - ``gmd_inv_gnoise``
     - f61585a
     - 134,653
     - 159,087
     - 0
     - 21,148.6
     - 49.0
     - 333.5
     - 38.8
     - 1,219.6
     - 12.9
     - proved
     - 246.8 / 226.8
     - 140.6 / 129.7
   * - ``gmd_inv_pack``
     - f61585a
     - 1,985
     - 6,163
     - 0
     - 447.4
     - 5.7
     - 721.7
     - 50.0
     - 1,034.1
     - 50.0
     - proved
     - none
     - none

The packer has no registers and so no reference pin, and its hold figures are the 50 ps of the port constraints.
It grew from 1,377 to 1,985 cells after synthesis with the exponent sum and the clamps of each stream, and its pins still fit the die at the 2.5 % of its own file.
The other three blocks are within 0.5 % of their cells after synthesis from commit 59257f7.

The least setup slack, 49.7 ps at the slow corner, is still that of ``gmd_linear_det.small`` between the same two registers of its SINR stages (``u_sinr.cv_quad[1][2][0]`` to ``u_sinr.cv_pair[1][1][37]``), 5.0 ps less than from commit 59257f7.
The least hold slack, 11.5 ps at the fast corner, is in its soft-symbol unit (``u_soft_sym.scaled_q[589]`` to ``u_soft_sym.g_lane[1].g_axis[1].u_axis.g_index_delay[4].index_q[5]``).
Hold repair inserted 49,439 buffers in ``gmd_linear_det.small``, 17,615 in ``gmd_inv_gnorm`` and 9,560 in ``gmd_inv_gnoise``.
With synthesis and the equivalence proof, the run took 8.7 minutes for ``gmd_linear_det.small``, 15.3 and 13.2 minutes for ``gmd_inv_gnorm`` and ``gmd_inv_gnoise`` side by side, and 1.2 minutes for the packer.
The largest process peaked at 4.1 GB of resident memory (``gmd_linear_det.small``), and 2.9 GB, 2.4 GB and 0.4 GB in the other three.
After ``pnr/report.py`` had read each block we deleted its step databases, layouts and parasitics, and kept the logs, reports and constraints.

Gate-level reset
----------------

``make gate-reset`` synthesizes the small build (2,112,491 cells with the inverter's input registers) and runs ``dv/gate/tb_reset_x.sv`` on the netlist from unknown register values, with the platform's cell models and no timing.
The testbench holds ``rst_n`` low for 16 cycles with every input idle, then runs 200 idle cycles.
It checks that ``s_axis_chan_tready``, ``s_axis_vec_tready``, ``pready``, ``pslverr``, ``m_axis_llr_tvalid`` and ``irq`` are known in every cycle after the first reset edge, and that all but ``pslverr`` are low while ``rst_n`` is low.
``m_axis_llr_tlast`` belongs to the output beat, like ``tdata``, ``tkeep`` and ``tuser``, so it is checked only while ``tvalid`` is high.
The netlist passes.
A copy of the testbench with ``rst_n`` never asserted fails on unknown ``tready``, ``tvalid`` and ``irq``, which shows that the check sees unknown values.

The netlist passed again after the inverter's input registers were merged (60 s, 2.7 GB of resident memory), again on the RTL of release 1.0 (commit 434b84b, 2,055,881 cells), and on the RTL with the MMSE path with priors (commit 909bcd3, 2,420,670 cells), where the testbench also drives the prior stream's ports idle and checks that ``s_axis_prior_tready`` is known and low in reset.

``make gate-top`` runs one MMSE, one DRSD and one pair mode top-level test and the IDD loop of each mode on the same netlist under cocotb (verification section).
On the netlist of release 1.0 the first two passed, with every record bit-exact, after a build that peaked at 14.4 GB of resident memory, in 158 s in all.
On the netlist of commit 909bcd3 the build peaked at 16.2 GB, the first two and ``idd_mmse`` passed, and ``idd_drsd`` in 822 s.
On the netlist of the pair mode RTL (commit ed790a4, 2,674,757 cells) ``make gate-reset`` passed, the build of ``make gate-top`` peaked at 18.9 GB, and all six of its tests passed, among them a pair mode packet with repasses and priors and the pair mode IDD loop.
