rtl/trace/cgn_trace.sv
