# The RAM wrappers' backdoor, which the top-level testbench loads and reads the memories through
TESTS += backdoor_rams
backdoor_rams_FILES := dv/top/tb_backdoor_rams.f
backdoor_rams_TOP   := tb_backdoor_rams
backdoor_rams_TIMEOUT := 300
