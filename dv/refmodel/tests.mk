# Reference model self-test
TESTS += refmodel_selftest
refmodel_selftest_FILES := dv/refmodel/tb_refmodel.f
refmodel_selftest_TOP   := tb_refmodel
refmodel_selftest_SEED  := 1
