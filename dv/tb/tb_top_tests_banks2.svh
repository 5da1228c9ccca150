// Top-level tests of the two-bank configuration, second set, included in tb_top
