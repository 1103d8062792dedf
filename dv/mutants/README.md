# Mutants

`table.tsv` holds one-line RTL faults drawn by `scripts/mutants.sh draw` (15 in
control units and 15 in the encoder datapath per draw, lines picked with `shuf`,
each fault the first operator of the script's fixed list that applies). These are
deliberate test bugs: `scripts/mutants.sh run` applies each one to a copy of the
tree under the build folder and runs the test named in its row, never touching the
product. A row is killed when that test fails on a clean build. A row that does not
build, or whose line is gone, is reported and leaves the count. `waivers.txt` lists
survivors accepted with a reason, at most two.
