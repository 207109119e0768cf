# Result RAM of the core front end's read side, pins facing the logic
set column {u_result_ram.gen_macros.gen_row\[0\].gen_column\[%d\].gen_128x64.u_macro}
place_macro -macro_name [format $column 0] -location {73.808 11.688} -orientation MX
place_macro -macro_name [format $column 1] -location {69.502 46.104} -orientation MX
place_macro -macro_name [format $column 2] -location {40.494 34.656} -orientation MY
