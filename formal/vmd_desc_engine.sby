# Descriptor engine proof of the import exclusion at the small build, with
# every neighbour input free, by PDR. The sequencer invariants in the harness
# make the property inductive.

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . vmd_desc_engine_fv.sv vmd_desc_engine.v vmd_desc_engine_fetch.v vmd_desc_engine_seq.v vmd_desc_engine_runs.v vmd_desc_engine_jobs.v vmd_desc_engine_errmap.v vmd_desc_engine_runset.v --top vmd_desc_engine_fv
prep -top vmd_desc_engine_fv
flatten
opt -full

[files]
vmd_desc_engine_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_desc_engine.v
../rtl/vmd_desc_engine_fetch.v
../rtl/vmd_desc_engine_seq.v
../rtl/vmd_desc_engine_runs.v
../rtl/vmd_desc_engine_jobs.v
../rtl/vmd_desc_engine_errmap.v
../rtl/vmd_desc_engine_runset.v
