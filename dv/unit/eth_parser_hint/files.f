+incdir+rtl
rtl/wg_pkg.sv
rtl/wg_eth_parser_finish.sv
rtl/wg_eth_parser.sv
dv/unit/eth_parser_hint/tb_eth_parser_hint.sv
