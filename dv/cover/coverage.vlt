`verilator_config
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/hash/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/models/*"
