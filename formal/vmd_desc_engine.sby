# Descriptor engine proofs at the small build by PDR. The import exclusion
# takes the whole engine with every neighbour input free, and the sequencer
# invariants in its harness make the property inductive. The run start
# handshake takes the sequencer alone with the error map's outputs free, so
# that it holds for an error of any rank in any cycle.

[tasks]
prove
seq

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang -I . vmd_desc_engine_fv.sv vmd_desc_engine.v vmd_desc_engine_fetch.v vmd_desc_engine_seq.v vmd_desc_engine_runs.v vmd_desc_engine_jobs.v vmd_desc_engine_errmap.v vmd_desc_engine_runset.v --top vmd_desc_engine_fv
prove: prep -top vmd_desc_engine_fv
seq: read_slang -I . vmd_desc_engine_seq_fv.sv vmd_desc_engine_seq.v --top vmd_desc_engine_seq_fv
seq: prep -top vmd_desc_engine_seq_fv
flatten
opt -full

[files]
vmd_desc_engine_fv.sv
vmd_desc_engine_seq_fv.sv
../rtl/vmd_defs.vh
../rtl/vmd_desc_engine.v
../rtl/vmd_desc_engine_fetch.v
../rtl/vmd_desc_engine_seq.v
../rtl/vmd_desc_engine_runs.v
../rtl/vmd_desc_engine_jobs.v
../rtl/vmd_desc_engine_errmap.v
../rtl/vmd_desc_engine_runset.v
