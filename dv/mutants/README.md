# Mutants

`table.tsv` holds one-line RTL faults drawn by `scripts/mutants.sh draw` (15 in
control units and 15 in the encoder datapath per draw, lines picked with `shuf`,
each fault the first operator of the script's fixed list that applies). These are
deliberate test bugs: `scripts/mutants.sh run` applies each one to a copy of the
tree under the build folder and runs the test named in its row, never touching the
product. A row is killed when that test fails on a clean build. A row that does not
build, or whose line is gone, is reported and leaves the count. `waivers.txt` lists
survivors accepted with a reason, at most two.

`make ci` runs every row as its own target (`make mutant-M01`), which fails when the
row survives without a waiver, and closes with `make mutants-count`, which fails when
a row has no result. The first row of each unit test fills a compiler cache under the
build folder, and the other rows of that unit start after it, so their builds compile
only the files that the fault changed. `make mutants` runs all rows in one target.

Only lines that reach synthesis are drawn. Lines under `` `ifndef SYNTHESIS ``, in
the `` `else `` branch of `` `ifdef SYNTHESIS `` and under `` `ifdef FORMAL `` hold the
assertions and simulation models of `rtl/`, and a fault there leaves the shipped
design unchanged. M09 was drawn before this rule and stays in the table with its
waiver. A line that is already a row, or that left the table, is not drawn again.

## Draws

| Rows | Seed | Note |
|---|---|---|
| M01 to M30 | not recorded | 15 control, 15 datapath |
| M31 | 2 | one datapath row in place of M25 (`draw 1 2 datapath`) |
| M32 | 3 | one control row in place of M03 (`draw 1 3 control`) |
| M33, M34 | 4 | two datapath rows in place of M21 and M29 (`draw 2 4 datapath`) |
| M35 to M44 | 5 | the decoder and the units it changed: control rows in `rtl/store` and the register file and SEU manager, datapath rows in `rtl/decoder` and `bz_encoder.sv` (`draw 10 5` with `DRAW_CONTROL` and `DRAW_DATAPATH` naming those files) |

## Rows that leave the table

Rows that have been run keep their fault text. Their line number is updated when lines
above it move, so that a text that stands twice in a file still names the drawn line. A row leaves the table only when it can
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
