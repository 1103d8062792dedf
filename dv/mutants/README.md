# Mutants

`table.tsv` holds one-line RTL faults drawn by `scripts/mutants.sh draw` (15 in
control units and 15 in the encoder datapath per draw, lines picked with `shuf`,
each fault the first operator of the script's fixed list that applies). These are
deliberate test bugs: `scripts/mutants.sh run` applies each one to a copy of the
tree under the build folder and runs the test named in its row, never touching the
product. A row is killed when that test fails on a clean build. A row that does not
build, or whose line is gone, gives no verdict and fails until it is mended or leaves
the table. `waivers.txt` lists survivors accepted with a reason, at most two.

`make ci` runs every row as its own target (`make mutant-M01`), which fails when the
row survives without a waiver or gives no verdict, and closes with `make mutants-count`,
which fails when a row has no result or gives no verdict. The first row of each unit test fills a compiler cache under the
build folder, and the other rows of that unit start after it, so their builds compile
only the files that the fault changed. `make mutants` runs all rows in one target.

Only lines that reach synthesis are drawn. Lines under `` `ifndef SYNTHESIS ``, in
the `` `else `` branch of `` `ifdef SYNTHESIS `` and under `` `ifdef FORMAL `` hold the
assertions and simulation models of `rtl/`, and a fault there leaves the shipped
design unchanged. M09 was drawn before this rule and stays in the table with its
waiver. A line that is already a row, or that left the table, is not drawn again.

A draw takes candidate lines from whole files. `DRAW_CONTROL` and `DRAW_DATAPATH` name
the files of each kind (an entry `FILE:FIRST-LAST` keeps only those lines of a file, so that
one unit's control and datapath lines can be drawn apart), and `DRAW_SINCE` set to a git revision keeps only the lines that
`git diff -U0` against that revision marks as added, so that a draw can cover the lines
of one change. A file that the revision does not hold counts as added whole.

## Draws

| Rows | Seed | Note |
|---|---|---|
| M01 to M30 | not recorded | 15 control, 15 datapath |
| M31 | 2 | one datapath row in place of M25 (`draw 1 2 datapath`) |
| M32 | 3 | one control row in place of M03 (`draw 1 3 control`) |
| M33, M34 | 4 | two datapath rows in place of M21 and M29 (`draw 2 4 datapath`) |
| M35 to M44 | 5 | the decoder and the units it changed: control rows in `rtl/store` and the register file and SEU manager, datapath rows in `rtl/decoder` and `bz_encoder.sv` (`draw 10 5` with `DRAW_CONTROL` and `DRAW_DATAPATH` naming those files) |
| M45 to M54 | 6 | lines added by the layer-shape change (`draw 10 6` with `DRAW_SINCE=efab936`). `DRAW_CONTROL` names the register file, the SEU manager and `bz_conv_filter.sv`, whose shape copy, selects and output forcing are control logic, because the first two hold only four candidate lines. All five control rows fell in `bz_conv_filter.sv`, two of them (M45, M46) on its product loops. `DRAW_DATAPATH` names the other files of `rtl/encoder` and `rtl/decoder` that the change touched, without `bz_dec_act_delay.sv` |
| M55, M56 | 7 | two datapath rows in place of M34 and M44 (`draw 2 7 datapath` with the files and revision of seed 6) |
| M57, M58 | 8 | two datapath rows in place of M20 and M27 (`draw 2 8 datapath`) |
| M59 to M66 | 9 | lines added by the dead-channel mask (`draw 8 9` with `DRAW_SINCE=2a12dc9`). `DRAW_CONTROL` names `bz_capture.sv`, whose side-band, parity stage ties, quarter and suspect logic are control logic, and the register file. `DRAW_DATAPATH` names `bz_capture_lane.sv` and `bz_capture_mask.sv`. The package and `bz_conv.sv`, which the change also touched, hold no candidate line. No row fell in the register file |
| M67 to M74 | 10 | lines added by the latent widths (`draw 8 10` with `DRAW_SINCE=eea14e0`). `DRAW_CONTROL` names the register file and `bz_trig_framer.sv`, whose format copy, width select and training step are control logic, and `DRAW_DATAPATH` names `bz_dense_latent.sv` and `bz_prbs7.sv`. No row fell in the register file |
| M75 to M82 | 11 | lines added by the score histogram (`draw 8 11` with `DRAW_SINCE=98ae190`). `DRAW_CONTROL` names the register file, the SEU manager and the control ranges of `bz_score_hist.sv` (the swap, pointer, sequence and latch registers, the request's verdict, the write and mark decisions, the marks and the events), and `DRAW_DATAPATH` the encoder, scorer and decoder files and the datapath ranges of `bz_score_hist.sv` (the binning, the bin registers, the source select, the increment, the bank writes and the host read). M79 fell on a line of the decoder's error stage that the change touched without changing its logic |
| M83 to M90 | 12 | lines added by the watchdog and its recoveries (`draw 8 12` with `DRAW_SINCE=c5f225e`). `DRAW_CONTROL` names the scope state, locked record, sequencer, reset lines, tag, rounds and status ranges of `bz_watchdog.sv`, the cut copy and held flag of `bz_accept_ctrl.sv`, the held requests, load refusal and restoring ranges of the register file, and the files of `rtl/store` and `rtl/timing`. `DRAW_DATAPATH` names `bz_wd_monitor.sv`, the verdict delay, FRAME check and monitor inputs of `bz_watchdog.sv`, and the drop, owed and lost arithmetic of `bz_accept_ctrl.sv`. All four control rows and three datapath rows fell in `bz_watchdog.sv`, and M85 left the table |
| M91 | 13 | one control row in place of M85 (`draw 1 13 control` with the files and revision of seed 12) |
| M92 to M99 | 14 | lines added by the best-choice payload (`draw 8 14` with `DRAW_SINCE=3a721e4`). `DRAW_CONTROL` names `bz_encoder.sv`, `bz_trig_framer.sv` and the register file, and `DRAW_DATAPATH` names `bz_best_select.sv` and `bz_best_choice.sv`. All four control rows fell in `bz_encoder.sv`, and M99 left the table |
| M100 | 15 | one control row in the framer's packing of the list (`draw 1 15 control` with `DRAW_CONTROL` naming `bz_trig_framer.sv` and the revision of seed 14), because no row of seed 14 fell in the framer |
| M101 | 16 | one datapath row in place of M99 (`draw 1 16 datapath` with the files and revision of seed 14) |
| M102 | 17 | one control row in place of M86 (`draw 1 17 control` with `DRAW_SINCE=c5f225e` and `DRAW_CONTROL` naming `bz_watchdog.sv`, `bz_accept_ctrl.sv` and the register file) |
| M103 to M108 | 18 | lines added by the super-cell payload (`draw 6 18` with `DRAW_SINCE=b22248f`): control rows from the register file, the framer and `bz_encoder.sv`, datapath rows from `bz_super_cells.sv` |
| M109 to M111 | 19 | three control rows in place of M94, M95 and M100 (`draw 3 19 control` with the files and revision of seed 18) |

## Rows that leave the table

Rows that have been run keep their fault text. Their line number is updated when lines
above it move, so that a text that stands twice in a file still names the drawn line.
`scripts/mutants.sh relocate` sets each row's line to the line that holds its text, the
one nearest the old line when there are several, and fails listing the rows whose text is
gone. A row leaves the table only when it can
never give a verdict, that is when it does not build or its line is gone for good.
It is then moved whole to `removed.tsv` with the reason, and a new row of the same
kind is drawn with a seed not used before. The draw numbers new rows after the
highest number in `table.tsv` and `removed.tsv`, so a number is never reused.

| Row | Reason |
|---|---|
| M25 | does not build, because the unit testbench deposits into `g_sums[30]`, which the mutated loop no longer generates |
| M03 | its line, the enable of the serializer output register, went when that register became triplicated; the same text now stands only on the CRC register's enable, another fault |
| M21 | its line moved to `bz_dense_latent.sv` when the dense layer was split into one slice per latent |
| M29 | its line went when the dense layer was split into one slice per latent |
| M44 | its line went when the activation delay became a ring of entries written and read by pointer, so no stage flag is left |
| M34 | its line went when the weight check was narrowed to the lanes that the shape reads, and the line now tests `row_errors_used`, which is another fault |
| M20 | its line went when the lane stages were merged, and the difference is now clamped from the borrow of one subtraction, which is another fault |
| M27 | its line went when each parity check was tied to the stage of the word that its register holds, and the energy register is now checked in stage 2 by another line |
| M85 | does not build, because the unit testbench upsets the copies of each reset line in `g_line[s].g_copy[k]`, which the mutated loop no longer generates |
| M86 | its line went when the grid-hold branch of the watchdog's record stopped setting the slot flag, which no unit reads before the record locks again |
| M99 | does not build, because the unit testbench deposits into the held lists in `g_hold[i]`, which the mutated loop no longer generates |
| M94 | its line went when the encoder's mismatch sum took the super-cell unit's mismatch as well |
| M95 | its line went when the encoder's parity-hit sum took the super-cell unit's hits as well |
| M100 | its line went when the framer passed the super cells like the list |
