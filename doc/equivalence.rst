=====================================================
Equivalence of the layout netlists with the RTL
=====================================================

1. Design of the proofs
=======================

The layout build (two FFT pipelines at 512 points, all three options) is
synthesized with the module borders of its units kept. Each kept unit has
the module name, ports and port directions of its RTL, and synthesis moves no
constant, inversion or logic across its border. The units are the module
instances of ``rdg_top`` and the sub-units of ``rdg_engine``. The Stolt
interpolator was too large for one proof, so its two lanes
(``rdg_stolt_lane``) are kept as units of their own, and within each lane
the sine table, reciprocal and divider. The sine table module is shared
with the steering lanes, which keep it too. Inside a unit the logic
is flattened and optimized as usual, but without the rewrites that are
hardest to prove. The default and no-option builds optimize across the
borders and are not proved.

``make equiv-synth`` walks the kept modules of the synthesized netlist from
the top down and proves each one against its own RTL, with the kept modules
below it as black boxes. The top level, the engine and the Stolt
interpolator therefore prove only their own glue logic. A black box has the
same ports on both sides, and each of its input pins is compared as an
output of the module around it. Each unit is proved with the parameters with
which its parent instantiates it, and each lane with its own lane index.

Every proof runs from reset. The reset input is held low for two clock
cycles, and from then on every output and every black-box input must agree
in every cycle, for any input sequence. Registers need not correspond one to
one, so registers that synthesis merged or removed are allowed. A register
without a reset may start in any state, provided that the RTL has a start
state that behaves the same. The sine, reciprocal and divider units have
no reset input and are compared from any start state in the same way. A
value that the RTL leaves open (an x) may be taken as any value.

The SRAM macros are black boxes in both designs and are compared at their
pins. Their contents and timing are outside the proof.

Proofs of the parts chain into a proof of the whole, because every unit
receives the same clock and reset input as the top, and a black box in its
parent's proof stands for exactly the ports that the unit's own proof
covers.

2. Chain for the routed netlist
===============================

The layout flow links the netlist flat, so the routed netlist has no unit
borders. It is proved equal to the synthesized netlist that it was made
from, and that netlist is proved equal to the RTL unit by unit, so the two
proofs chain. ``make equiv`` first checks that the flow's copy of its input
is the same file, byte for byte, as the synthesized netlist, and that this
netlist passed ``make equiv-synth`` (by its SHA-256). It then compares the
routed netlist with it.

Layout sizes, buffers and places cells, rebuilds some logic in timing
repair and builds the clock tree, but keeps the registers and their names.
The comparison pairs every register of the routed netlist with the register
of the same name in the synthesized netlist and proves every register input
and every output equal, from any state. A register that the flow removed
must not be read by anything that is compared. The flow writes no fill,
decap or antenna cells into its netlist, so nothing has to be removed
before the comparison.

3. Results
==========

The following table lists the proofs of ``make equiv-synth`` on the
synthesized netlist of the layout build, with the cells of each unit's own
logic (kept units below it excluded), its SRAM macros, the result and the
run time. Two proofs ran at a time on a shared machine of eight cores, each
with a wall budget of 600 s plus 240 s for every 100,000 cells.

==========================================  ==================  =======  ======  ==========  =====
Instance                                    Module                Cells  Macros  Result       Time
==========================================  ==================  =======  ======  ==========  =====
rdg_top                                     rdg_top                 283       0  equivalent    1 s
u_acq_pace                                  rdg_acq_pace          9,225       0  equivalent    2 s
u_acq_writer                                rdg_acq_writer       80,750       8  equivalent   35 s
u_afe_ingest                                rdg_afe_ingest       21,675       0  equivalent    4 s
u_axi_mgr                                   rdg_axi_mgr          12,706       0  equivalent    4 s
u_compounder                                rdg_compounder       70,316      16  equivalent   19 s
u_ddc                                       rdg_ddc             173,894       0  equivalent   26 s
u_engine                                    rdg_engine              413       0  equivalent    1 s
u_engine/u_align                            rdg_fft_align         6,830       4  equivalent    1 s
u_engine/u_ch_mask                          rdg_ch_mask          64,014       3  equivalent   18 s
u_engine/u_dma_rd                           rdg_dma_rd           12,137      40  equivalent    3 s
u_engine/u_dma_wr                           rdg_dma_wr            6,983      16  equivalent    1 s
u_engine/u_fft                              rdg_fft_engine      114,021      26  equivalent   68 s
u_engine/u_sign                             rdg_stolt_sign        1,132       0  equivalent    1 s
u_engine/u_steer                            rdg_steer            33,507       0  equivalent   20 s
u_engine/u_steer/g_lane[0].u_sincos         rdg_sincos            9,023       0  equivalent   11 s
u_engine/u_steer/g_lane[1].u_sincos         rdg_sincos            9,047       0  equivalent    8 s
u_engine/u_stolt                            rdg_stolt            14,149       0  equivalent    6 s
u_engine/u_stolt/g_lane[0].u_lane           rdg_stolt_lane       87,881       4  equivalent   82 s
u_engine/u_stolt/g_lane[0].u_lane/u_divide  rdg_divide           17,271       0  equivalent    2 s
u_engine/u_stolt/g_lane[0].u_lane/u_recip   rdg_recip             9,426       0  equivalent    1 s
u_engine/u_stolt/g_lane[0].u_lane/u_sincos  rdg_sincos            8,984       0  equivalent   10 s
u_engine/u_stolt/g_lane[1].u_lane           rdg_stolt_lane       88,504       4  equivalent   87 s
u_engine/u_stolt/g_lane[1].u_lane/u_divide  rdg_divide           17,129       0  equivalent    2 s
u_engine/u_stolt/g_lane[1].u_lane/u_recip   rdg_recip             9,307       0  equivalent    1 s
u_engine/u_stolt/g_lane[1].u_lane/u_sincos  rdg_sincos            8,996       0  equivalent   10 s
u_health_impulse                            rdg_health_impulse   97,170       0  equivalent   34 s
u_regs                                      rdg_regs             50,568       0  equivalent   15 s
u_seq                                       rdg_seq              32,555       0  equivalent   15 s
==========================================  ==================  =======  ======  ==========  =====

4. Limits
=========

The run time of one proof can vary widely between runs of the same job on
the same netlist, so ``make equiv-synth`` can end without an answer on a
netlist that another run proves. Section 5 gives the case seen.

The proofs cover the layout build alone. The default and no-option builds
share the RTL but are synthesized across the borders and are not proved.

A proof from reset says nothing about the netlist before the reset has been
held for two cycles. The block has one clock and no clock gates or scan, and
glitches on the reset or clock were checked only by the checker's own guard,
not signed off.

The SRAM macros are compared at their pins only. Their behaviour is that of
the macro models in simulation, which the proofs do not use.

A value that the RTL leaves open may take any value in the netlist. The RTL
findings of each proof list where such values arise (reads past an array
end, ``unique`` cases).

5. Runs
=======

The table above is from one run of ``make equiv-synth`` on the present
netlist, 244 s of wall time. The synthesized netlist has 1,067,896 cells and
121 SRAM macros, and the proofs cover every cell outside the macros exactly
once.

The routed netlist of the layout was compared with its synthesized netlist,
which is byte for byte the netlist of the table (``make equiv``).
1,304,642 routed cells against 1,067,896 synthesized ones (each beside 121
macros) were proved equal in 19 s with 2.1 GB, with every register paired by
name. The routed netlist is therefore proved equal to the RTL through the
chain.

On the previous release the proof of the acquisition writer gave no answer
within its budget of 794 s in one run of ``make equiv-synth``, and within
2,400 s in a run of that job alone, while another run on the same netlist
proved it in 138 s. On the present netlist the one run made proved it in
35 s. Keeping the channel statistics (``rdg_health_stats``) as a unit of its
own proved them in 14 to 20 s in trials, but in one trial the proof of the
rest of the writer ended in an error of the checker within 4 s, which was not
looked into, so the border was not added.

A planted change of one gate in a unit netlist and in a routed netlist of a
small unit, and a netlist whose kept child had other ports than its RTL,
were all reported as differences.
