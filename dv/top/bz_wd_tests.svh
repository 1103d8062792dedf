`include "tests/test_wd_scrub.svh"
`include "tests/test_wd_i2c.svh"
`include "tests/test_wd_disabled.svh"
`include "tests/test_wd_store_load.svh"
`include "tests/test_wd_upset.svh"
`include "tests/test_wd_readback.svh"
`include "tests/test_wd_lost_saturation.svh"

`BZ_TEST("wd_scrub", test_wd_scrub())
`BZ_TEST("wd_i2c", test_wd_i2c())
`BZ_TEST("wd_disabled", test_wd_disabled())
`BZ_TEST("wd_i2c_disabled", test_wd_i2c_disabled())
`BZ_TEST("wd_store_load", test_wd_store_load())
`BZ_TEST("wd_upset", test_wd_upset())
`BZ_TEST("wd_readback", test_wd_readback())
`BZ_TEST("wd_lost_saturation", test_wd_lost_saturation())
