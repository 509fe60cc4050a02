// Test groups, one a line, each the file unv_tb_<group>_tests.svh with its dispatch pair
`UNV_TB_GROUP(arb)
`UNV_TB_GROUP(data)
`UNV_TB_GROUP(ctrl)
`UNV_TB_GROUP(wait)
`UNV_TB_GROUP(misc)
`UNV_TB_GROUP(feat)
`UNV_TB_GROUP(rules)
`UNV_TB_GROUP(clear)
