from test_twt import exchanges, random_seed_1, registers, reply_table  # noqa: F401
