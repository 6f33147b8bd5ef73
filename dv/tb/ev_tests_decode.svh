// DELTA, VERIFY, RECOVER and REPAIR tests

`include "ev_write_watch.svh"
`include "ev_decode_test.svh"
`include "ev_tests_recover.svh"
`include "ev_tests_delta.svh"
`include "ev_tests_verify.svh"
`include "ev_tests_repair.svh"
`include "ev_tests_stop.svh"
