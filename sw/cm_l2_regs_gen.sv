// Prints sw/include/cm_l2_regs.h from the register package, so that the header and the RTL
// cannot disagree. Run it with make regs. With +doc= it also prints the offsets, resets, fields,
// interrupt bits, error kinds and counters as the Registers chapter names them, one per line, and
// make lint compares them with the chapter's tables.
module cm_l2_regs_gen;
  import cm_pkg::*;
  import cm_reg_pkg::*;

  int file;
  int doc_file;

  function automatic string hex(longint unsigned value, int unsigned digits);
    string text;
    text = $sformatf("%08x", value[31:0]);
    text = text.toupper();
    return {"0x", text.substr(8 - digits, 7), "u"};
  endfunction

  function automatic longint unsigned mask(int unsigned lsb, int unsigned width);
    return ((64'h1 << width) - 1) << lsb;
  endfunction

  task automatic line(string text = "");
    $fdisplay(file, "%s", text);
  endtask

  task automatic offset(string name, longint unsigned value);
    line($sformatf("#define CM_L2_%s %s", name, hex(value, 3)));
  endtask

  task automatic value(string name, longint unsigned number);
    line($sformatf("#define CM_L2_%s %s", name, hex(number, 8)));
  endtask

  task automatic number(string name, longint unsigned count);
    line($sformatf("#define CM_L2_%s %0du", name, count));
  endtask

  task automatic flag(string name, int unsigned position);
    line($sformatf("#define CM_L2_%s (1u << %0d)", name, position));
  endtask

  task automatic field(string name, int unsigned lsb, int unsigned width);
    number({name, "_SHIFT"}, lsb);
    value({name, "_MASK"}, mask(lsb, width));
  endtask

  // chapter facts
  task automatic fact(string text);
    if (doc_file != 0) $fdisplay(doc_file, "%s", text);
  endtask

  task automatic doc_register(string name, string offset_text, string reset_text = "");
    fact($sformatf("register %s %s", name, offset_text));
    if (reset_text != "") fact($sformatf("reset %s %s", name, reset_text));
  endtask

  function automatic string offset_text(longint unsigned value);
    string text;
    text = $sformatf("%03x", value[11:0]);
    return {"0x", text.toupper()};
  endfunction

  function automatic string reset_text(longint unsigned value);
    string text;
    text = $sformatf("%08x", value[31:0]);
    return {"0x", text.toupper()};
  endfunction

  function automatic string record_offset(int unsigned position);
    return $sformatf("%s + 0x%0X k", offset_text(REG_ERROR_BASE + position), ERROR_STRIDE);
  endfunction

  function automatic string counter_offset(int unsigned position);
    return $sformatf(
        "%s + 0x%0X c + 0x%0X n",
        offset_text(
            REG_COUNTER_BASE + position
        ),
        COUNTER_CORE_STRIDE,
        COUNTER_STRIDE
    );
  endfunction

  task automatic doc_field(string name, int unsigned lsb, int unsigned width);
    if (width == 1) fact($sformatf("field %s [%0d]", name, lsb));
    else fact($sformatf("field %s [%0d:%0d]", name, lsb + width - 1, lsb));
  endtask

  task automatic write_doc();
    doc_register("ID", offset_text(REG_ID), reset_text(ID_VALUE));
    doc_register("VERSION", offset_text(REG_VERSION), reset_text(VERSION_VALUE));
    doc_register("BUILD", offset_text(REG_BUILD));
    doc_register("STATUS", offset_text(REG_STATUS));
    doc_register("MIGRATION", offset_text(REG_MIGRATION), reset_text(MIGRATION_RESET));
    doc_register("RATE", offset_text(REG_RATE), reset_text(RATE_RESET));
    doc_register("PLACEMENT", offset_text(REG_PLACEMENT), reset_text(PLACEMENT_RESET));
    doc_register("COUNTER_CTRL", offset_text(REG_COUNTER_CTRL));
    doc_register("MAINT_ADDR_LO", offset_text(REG_MAINT_ADDR_LO));
    doc_register("MAINT_ADDR_HI", offset_text(REG_MAINT_ADDR_HI));
    doc_register("MAINT_WAY", offset_text(REG_MAINT_WAY));
    doc_register("MAINT_CMD", offset_text(REG_MAINT_CMD));
    doc_register("MAINT_STATUS", offset_text(REG_MAINT_STATUS));
    doc_register("IRQ_STATUS", offset_text(REG_IRQ_STATUS));
    doc_register("IRQ_ENABLE", offset_text(REG_IRQ_ENABLE), reset_text(IRQ_ENABLE_RESET));
    doc_register("INJECT", offset_text(REG_INJECT));
    doc_register("ERR_k_ADDR_LO", record_offset(ERROR_ADDR_LO));
    doc_register("ERR_k_ADDR_HI", record_offset(ERROR_ADDR_HI));
    doc_register("ERR_k_COUNT", record_offset(ERROR_COUNT));
    doc_register("ERR_k_STATUS", record_offset(ERROR_STATUS));
    doc_register("CNT_c_n_LO", counter_offset(0));
    doc_register("CNT_c_n_HI", counter_offset(4));

    doc_field("BUILD.CORES", BUILD_CORES_LSB, BUILD_CORES_W);
    doc_field("BUILD.BANKSETS", BUILD_BANKSETS_LSB, BUILD_BANKSETS_W);
    doc_field("BUILD.MSHRS", BUILD_MSHRS_LSB, BUILD_MSHRS_W);
    doc_field("BUILD.BANK_KB", BUILD_BANK_KB_LSB, BUILD_BANK_KB_W);
    doc_field("STATUS.INIT_DONE", STATUS_INIT_DONE, 1);
    doc_field("STATUS.MAINT_BUSY", STATUS_MAINT_BUSY, 1);
    doc_field("MIGRATION.ENABLE", MIGRATION_ENABLE, 1);
    doc_field("MIGRATION.YARD_THRESHOLD", MIGRATION_YARD_LSB, THRESHOLD_W);
    doc_field("MIGRATION.HUB_THRESHOLD", MIGRATION_HUB_LSB, THRESHOLD_W);
    doc_field("RATE.TOKENS", RATE_TOKENS_LSB, RATE_TOKENS_W);
    doc_field("RATE.PERIOD", RATE_PERIOD_LSB, RATE_PERIOD_W);
    doc_field("PLACEMENT.STATIC", PLACEMENT_STATIC, 1);
    doc_field("MAINT_ADDR_LO.ADDR", LINE_OFFSET_W, 32 - LINE_OFFSET_W);
    doc_field("MAINT_ADDR_HI.ADDR", 0, PADDR_W - 32);
    doc_field("MAINT_WAY.SET", MAINT_WAY_SET_LSB, MAINT_WAY_SET_W);
    doc_field("MAINT_WAY.WAY", MAINT_WAY_WAY_LSB, MAINT_WAY_WAY_W);
    doc_field("MAINT_WAY.BANK", MAINT_WAY_BANK_LSB, MAINT_WAY_BANK_W);
    doc_field("MAINT_WAY.BANKSET", MAINT_WAY_BANKSET_LSB, MAINT_WAY_BANKSET_W);
    doc_field("MAINT_CMD.OP", MAINT_CMD_OP_LSB, MAINT_CMD_OP_W);
    doc_field("MAINT_CMD.TARGET", MAINT_CMD_TARGET_LSB, MAINT_CMD_TARGET_W);
    doc_field("MAINT_CMD.START", MAINT_CMD_START, 1);
    doc_field("MAINT_STATUS.DONE", MAINT_STATUS_DONE, 1);
    doc_field("MAINT_STATUS.BUSY", MAINT_STATUS_BUSY, 1);
    doc_field("INJECT.KIND", INJECT_KIND_LSB, INJECT_KIND_W);
    doc_field("INJECT.BIT", INJECT_BIT_LSB, INJECT_BIT_W);
    doc_field("INJECT.BANK", INJECT_BANK_LSB, INJECT_BANK_W);
    doc_field("INJECT.BANKSET", INJECT_BANKSET_LSB, INJECT_BANKSET_W);
    doc_field("INJECT.ARM", INJECT_ARM, 1);

    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      fact($sformatf("irq %0d %s", kind, error_name(cm_error_e'(kind))));
    end
    fact($sformatf("irq %0d MAINT_DONE", IRQ_MAINT_DONE));
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      fact($sformatf("error %0d %s", kind, error_name(cm_error_e'(kind))));
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      fact($sformatf("counter %0d %s", counter, counter_name(cm_counter_e'(counter))));
    end
  endtask

  initial begin
    string path;
    string doc_path;
    if (!$value$plusargs("out=%s", path)) begin
      $fatal(1, "give the header path with +out=");
    end
    file = $fopen(path, "w");
    if (file == 0) begin
      $fatal(1, "cannot write %s", path);
    end
    if ($value$plusargs("doc=%s", doc_path)) begin
      doc_file = $fopen(doc_path, "w");
      if (doc_file == 0) begin
        $fatal(1, "cannot write %s", doc_path);
      end
      write_doc();
      $fclose(doc_file);
    end

    line(
        "/* Generated by sw/cm_l2_regs_gen.sv from rtl/cm_reg_pkg.sv (make regs). Do not edit. */");
    line("#ifndef CM_L2_REGS_H");
    line("#define CM_L2_REGS_H");
    line();

    line("/* identification */");
    offset("ID", REG_ID);
    offset("VERSION", REG_VERSION);
    offset("BUILD", REG_BUILD);
    value("ID_VALUE", ID_VALUE);
    value("VERSION_VALUE", VERSION_VALUE);
    field("BUILD_CORES", BUILD_CORES_LSB, BUILD_CORES_W);
    field("BUILD_BANKSETS", BUILD_BANKSETS_LSB, BUILD_BANKSETS_W);
    field("BUILD_MSHRS", BUILD_MSHRS_LSB, BUILD_MSHRS_W);
    field("BUILD_BANK_KB", BUILD_BANK_KB_LSB, BUILD_BANK_KB_W);
    line();

    line("/* status */");
    offset("STATUS", REG_STATUS);
    flag("STATUS_INIT_DONE", STATUS_INIT_DONE);
    flag("STATUS_MAINT_BUSY", STATUS_MAINT_BUSY);
    line();

    line("/* migration control */");
    offset("MIGRATION", REG_MIGRATION);
    flag("MIGRATION_ENABLE", MIGRATION_ENABLE);
    field("MIGRATION_YARD_THRESHOLD", MIGRATION_YARD_LSB, THRESHOLD_W);
    field("MIGRATION_HUB_THRESHOLD", MIGRATION_HUB_LSB, THRESHOLD_W);
    value("MIGRATION_RESET", MIGRATION_RESET);
    offset("RATE", REG_RATE);
    field("RATE_TOKENS", RATE_TOKENS_LSB, RATE_TOKENS_W);
    field("RATE_PERIOD", RATE_PERIOD_LSB, RATE_PERIOD_W);
    value("RATE_RESET", RATE_RESET);
    line();

    line("/* placement of new lines */");
    offset("PLACEMENT", REG_PLACEMENT);
    flag("PLACEMENT_STATIC", PLACEMENT_STATIC);
    value("PLACEMENT_RESET", PLACEMENT_RESET);
    line();

    line("/* counter control */");
    offset("COUNTER_CTRL", REG_COUNTER_CTRL);
    flag("COUNTER_CTRL_CLEAR", COUNTER_CLEAR);
    line();

    line("/* maintenance operations */");
    offset("MAINT_ADDR_LO", REG_MAINT_ADDR_LO);
    offset("MAINT_ADDR_HI", REG_MAINT_ADDR_HI);
    value("MAINT_ADDR_LO_MASK", mask(LINE_OFFSET_W, 32 - LINE_OFFSET_W));
    value("MAINT_ADDR_HI_MASK", mask(0, PADDR_W - 32));
    offset("MAINT_WAY", REG_MAINT_WAY);
    field("MAINT_WAY_SET", MAINT_WAY_SET_LSB, MAINT_WAY_SET_W);
    field("MAINT_WAY_WAY", MAINT_WAY_WAY_LSB, MAINT_WAY_WAY_W);
    field("MAINT_WAY_BANK", MAINT_WAY_BANK_LSB, MAINT_WAY_BANK_W);
    field("MAINT_WAY_BANKSET", MAINT_WAY_BANKSET_LSB, MAINT_WAY_BANKSET_W);
    offset("MAINT_CMD", REG_MAINT_CMD);
    field("MAINT_CMD_OP", MAINT_CMD_OP_LSB, MAINT_CMD_OP_W);
    field("MAINT_CMD_TARGET", MAINT_CMD_TARGET_LSB, MAINT_CMD_TARGET_W);
    flag("MAINT_CMD_START", MAINT_CMD_START);
    number("MAINT_OP_CLEAN", MAINT_CLEAN);
    number("MAINT_OP_INVALIDATE", MAINT_INVALIDATE);
    number("MAINT_OP_CLEAN_INVALIDATE", MAINT_CLEAN_INVALIDATE);
    number("MAINT_TARGET_ADDRESS", MAINT_TARGET_ADDRESS);
    number("MAINT_TARGET_WAY", MAINT_TARGET_WAY);
    number("MAINT_TARGET_FLUSH", MAINT_TARGET_FLUSH);
    offset("MAINT_STATUS", REG_MAINT_STATUS);
    flag("MAINT_STATUS_DONE", MAINT_STATUS_DONE);
    flag("MAINT_STATUS_BUSY", MAINT_STATUS_BUSY);
    line();

    line("/* interrupt, one cause per error record and one for maintenance */");
    offset("IRQ_STATUS", REG_IRQ_STATUS);
    offset("IRQ_ENABLE", REG_IRQ_ENABLE);
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      flag({"IRQ_", error_name(cm_error_e'(kind))}, kind);
    end
    flag("IRQ_MAINT_DONE", IRQ_MAINT_DONE);
    value("IRQ_ENABLE_RESET", IRQ_ENABLE_RESET);
    line();

    line("/* error injection */");
    offset("INJECT", REG_INJECT);
    field("INJECT_KIND", INJECT_KIND_LSB, INJECT_KIND_W);
    field("INJECT_BIT", INJECT_BIT_LSB, INJECT_BIT_W);
    field("INJECT_BANK", INJECT_BANK_LSB, INJECT_BANK_W);
    field("INJECT_BANKSET", INJECT_BANKSET_LSB, INJECT_BANKSET_W);
    flag("INJECT_ARM", INJECT_ARM);
    number("INJECT_DATA_SINGLE", INJECT_DATA_SINGLE);
    number("INJECT_DATA_DOUBLE", INJECT_DATA_DOUBLE);
    number("INJECT_TAG_PARITY", INJECT_TAG_PARITY);
    number("INJECT_TAG_EMPTY", INJECT_TAG_EMPTY);
    line();

    line("/* error log, one record per kind */");
    for (int kind = 0; kind < ERROR_KINDS; kind++) begin
      number({"ERROR_", error_name(cm_error_e'(kind))}, kind);
    end
    number("ERROR_KINDS", ERROR_KINDS);
    line();
    record("ERR_ADDR_LO", ERROR_ADDR_LO);
    record("ERR_ADDR_HI", ERROR_ADDR_HI);
    record("ERR_COUNT", ERROR_COUNT);
    record("ERR_STATUS", ERROR_STATUS);
    flag("ERR_STATUS_VALID", ERROR_STATUS_VALID);
    line();

    line("/* per-core counters, each a low and a high word */");
    for (int counter = 0; counter < COUNTERS; counter++) begin
      number({"COUNTER_", counter_name(cm_counter_e'(counter))}, counter);
    end
    number("COUNTERS", COUNTERS);
    line();
    line($sformatf(
         "#define CM_L2_CNT_LO(core, counter) (%s + 0x%0xu * (core) + 0x%0xu * (counter))",
         hex(
             REG_COUNTER_BASE, 3
         ),
         COUNTER_CORE_STRIDE,
         COUNTER_STRIDE
         ));
    line($sformatf(
         "#define CM_L2_CNT_HI(core, counter) (%s + 0x%0xu * (core) + 0x%0xu * (counter))",
         hex(
             REG_COUNTER_BASE + 4, 3
         ),
         COUNTER_CORE_STRIDE,
         COUNTER_STRIDE
         ));
    value("CNT_HI_MASK", mask(0, COUNTER_W - 32));
    line();
    line("#endif");
    $fclose(file);
    $finish;
  end

  task automatic record(string name, int unsigned position);
    line($sformatf(
         "#define CM_L2_%s(kind) (%s + 0x%0xu * (kind))",
         name,
         hex(
             REG_ERROR_BASE + position, 3
         ),
         ERROR_STRIDE
         ));
  endtask

  // enum names without their prefix
  function automatic string error_name(cm_error_e kind);
    string name;
    name = kind.name();
    return name.substr(6, name.len() - 1);
  endfunction

  function automatic string counter_name(cm_counter_e counter);
    string name;
    name = counter.name();
    return name.substr(8, name.len() - 1);
  endfunction

endmodule
