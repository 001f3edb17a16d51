# One ingress lane queue, 4 links, a 4-entry window and the package's queue
# cut down to 4 words, by k-induction on five groups of properties
[tasks]
sent
window
banks
behind
sums
reach

[options]
~reach: mode prove
~reach: depth 1
reach: mode cover
reach: depth 16

[engines]
~reach: smtbmc bitwuzla
reach: smtbmc yices

[script]
!sed -e 's/QueueDepth = 128;/QueueDepth = 4;/' akt_pkg.sv > akt_pkg_queue.sv
!grep -q 'QueueDepth = 4;' akt_pkg_queue.sv
sent: read_slang -G GROUP=0 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
window: read_slang -G GROUP=1 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
banks: read_slang -G GROUP=2 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
behind: read_slang -G GROUP=3 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
sums: read_slang -G GROUP=4 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
reach: read_slang -G GROUP=0 akt_pkg_queue.sv akt_ram_1r1w.sv akt_queue_candidates.sv akt_ingress_queue.sv akt_queue_formal.sv --top akt_queue_formal
prep -top akt_queue_formal
memory_map
opt_clean

[files]
../../rtl/akt_pkg.sv
../../rtl/ram/akt_ram_1r1w.sv
../../rtl/queues/akt_queue_candidates.sv
../../rtl/queues/akt_ingress_queue.sv
akt_queue_formal.sv
