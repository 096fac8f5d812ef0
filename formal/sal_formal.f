formal/sal_formal_pkg.sv
formal/sal_formal_cluster.sv
formal/sal_formal_io.sv
formal/sal_formal_memory.sv
formal/sal_props.sv
formal/sal_formal_top.sv
