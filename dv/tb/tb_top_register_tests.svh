// ITER limits: maximum at most 32, guaranteed 1 to maximum, a refused write keeps the register
task automatic test_iter_fields();
  reset_dut();
  wait_ready();
  reg_check(REG_ITER, IterDefault, "ITER after reset", 32'h3F3F);

  // maximum above 32
  reg_write_error(REG_ITER, 32'h0000_210C, 1, "maximum 33");
  reg_check(REG_ITER, IterDefault, "ITER after maximum 33", 32'h3F3F);
  reg_write_error(REG_ITER, 32'h0000_3F0C, 1, "maximum 63");
  reg_write_error(REG_ITER, 32'h0000_3F3F, 1, "maximum 63, guaranteed 63");
  reg_write_error(REG_ITER, 32'h0000_2101, 1, "maximum 33, guaranteed 1");
  reg_check(REG_ITER, IterDefault, "ITER after refused maxima", 32'h3F3F);

  // at the limit, and bits outside the fields ignored
  reg_write_error(REG_ITER, 32'h0000_2020, 0, "maximum 32, guaranteed 32");
  reg_check(REG_ITER, 32'h0000_2020, "ITER at the limit", 32'h3F3F);
  reg_write_error(REG_ITER, 32'hFFFF_E0C5, 0, "maximum 32, guaranteed 5, bits outside the fields");
  reg_check(REG_ITER, 32'h0000_2005, "ITER with bits outside the fields", 32'hFFFF_FFFF);

  // the guaranteed field's own rule still holds below the limit
  reg_write_error(REG_ITER, 32'h0000_1000, 1, "guaranteed 0");
  reg_write_error(REG_ITER, 32'h0000_1011, 1, "guaranteed above maximum");
  reg_check(REG_ITER, 32'h0000_2005, "ITER after refused guaranteed values", 32'h3F3F);
  reg_write_error(REG_ITER, 32'h0000_0101, 0, "maximum 1, guaranteed 1");
  reg_check(REG_ITER, 32'h0000_0101, "ITER at one iteration", 32'h3F3F);
  reg_write(REG_ITER, IterDefault);
  reg_check(REG_ITER, IterDefault, "ITER restored", 32'h3F3F);
endtask

`TB_TOP_TEST(iter_fields)
