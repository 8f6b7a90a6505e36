# Gather scheduler proofs at 2 and 4 pipelines and 4 banks. The grant is
# proved by PDR, the credit and bound properties by k-induction at depth 10
# with the window and list invariants as induction hints. The bound tasks
# use Bitwuzla, which decides them faster than Yices.

[tasks]
grant_p2 grant p2
grant_p4 grant p4
credit_p2 credit p2
credit_p4 credit p4
bound_p2 bound p2
bound_p4 bound p4
cover_p2 cover p2
cover_p4 cover p4

[options]
grant: mode prove
credit: mode prove
bound: mode prove
cover: mode cover
~cover: depth 10
cover: depth 16

[engines]
grant: abc pdr
credit: smtbmc yices
bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -I . fv_config.svh vmd_gather_sched_fv.sv vmd_gather_sched.v vmd_gather_sched_window.v vmd_gather_sched_bank.v vmd_rr_arb.v --top vmd_gather_sched_fv
prep -top vmd_gather_sched_fv
grant: flatten
grant: opt -full
grant: techmap
grant: opt -fast
grant: setundef -anyseq

[file fv_config.svh]
grant: `define FV_GRANT
credit: `define FV_WINDOW
credit: `define FV_CREDIT
bound: `define FV_WINDOW
bound: `define FV_LISTS
bound: `define FV_BOUND
cover: `define FV_GRANT
cover: `define FV_WINDOW
cover: `define FV_LISTS
cover: `define FV_CREDIT
cover: `define FV_BOUND
p2: `define FV_PIPES 2
p4: `define FV_PIPES 4

[files]
vmd_gather_sched_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_gather_sched.v
../rtl/vmd_gather_sched_window.v
../rtl/vmd_gather_sched_bank.v
../rtl/vmd_rr_arb.v
