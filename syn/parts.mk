# synthesis parts, lowest first. Each part is synthesized once, as its own flow run with
# every other part black-boxed, so a module instantiated several times is mapped once.
UMT_SYNTH_PARTS_small = umt_scl_pe_path umt_scl_pe umt_psum_group umt_psum umt_engine umt_top
UMT_SYNTH_PARTS_large = umt_scl_pe_path umt_scl_pe umt_psum_group umt_psum umt_engine umt_top

# parts that their parents time through an extracted timing model instead of the netlist
UMT_SYNTH_MODELS = umt_engine

# part parameters that an instance may set to another value than the part's own run.
# ENGINE_ID is read only by an elaboration check, so every engine has the same netlist.
UMT_SYNTH_FREE_PARAMS = umt_engine.ENGINE_ID
