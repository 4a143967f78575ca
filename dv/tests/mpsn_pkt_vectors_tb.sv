// =============================================================================
// mpsn_pkt_vectors_tb.sv : packet check functions against worked vectors
// =============================================================================

module mpsn_pkt_vectors_tb;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;

  int failures;

  task automatic expect_pkt(string name, pkt_bits_t got, pkt_bits_t want);
    if (got !== want) begin
      failures++;
      $error("%s: built %032h, vector %032h", name, got, want);
    end else begin
      $display("NOTE    %s matches", name);
    end
  endtask

  task automatic expect_parse(string name, pkt_bits_t p, logic [63:0] want_plain);
    hdr_t        hdr;
    logic [63:0] plain;
    bit          hec_ok;
    bit          crc_ok;
    tb_parse(p, hdr, plain, hec_ok, crc_ok);
    if (!hec_ok || !crc_ok || plain !== want_plain) begin
      failures++;
      $error("%s: parse hec %0d crc %0d plain %016h, want %016h", name, hec_ok,
             crc_ok, plain, want_plain);
    end
  endtask

  initial begin
    pkt_bits_t   v;
    pkt_bits_t   built;
    logic [63:0] plain;
    hdr_bits_t   h;
    logic [39:0] hbytes;
    failures = 0;

    // Worked vectors
    expect_pkt("V1 idle", tb_idle(), 128'h00_00_00_00_00_55_54_44_D7_13_14_C9_71_20_00_68);
    expect_pkt("V2 write",
               tb_build(tb_hdr(1, 5, 3, 0, 1, 0, 5, 16'h0010), {32'h12345678, 32'h0}),
               128'h45_31_05_00_10_7F_38_CA_A4_7A_EE_52_11_00_F5_C7);
    expect_pkt("V3 pending",
               tb_build(tb_hdr(2, 5, 3, 0, 1, 0, 5, 16'h0010), tb_rsp_plain(0, 0, 0, 0, 0)),
               128'h85_31_05_00_10_20_D4_26_CC_F1_5A_B4_62_67_C5_3E);
    expect_pkt("V4 final",
               tb_build(tb_hdr(2, 5, 3, 0, 1, 0, 5, 16'h0010), tb_rsp_plain(1, 0, 0, 0, 0)),
               128'h85_31_05_00_10_20_54_26_CC_F1_5A_B4_62_67_38_BF);
    expect_pkt("V5 read response",
               tb_build(tb_hdr(2, 63, 15, 1, 0, 1, 127, 16'h8000),
                        tb_rsp_plain(1, 0, 0, 0, 32'hCAFEF00D)),
               128'hBF_F4_FF_80_00_62_C8_C3_13_55_D4_92_4D_32_59_EF);
    expect_pkt("V6 broadcast",
               tb_build(tb_hdr(3, 2, 7, 2, 1, 0, 9, 16'h0123), {32'h0000ABCD, 32'h0}),
               128'hC2_79_09_01_23_9C_82_A0_06_03_2D_9A_F7_7C_1E_8B);
    expect_pkt("V7 compare-and-write",
               tb_build(tb_hdr(1, 9, 0, 0, 2, 0, 33, 16'h0042), {32'h10, 32'h11}),
               128'h49_02_21_00_42_2B_45_66_86_BE_60_D2_3C_12_E5_29);
    expect_parse("V5 parse", 128'hBF_F4_FF_80_00_62_C8_C3_13_55_D4_92_4D_32_59_EF,
                 tb_rsp_plain(1, 0, 0, 0, 32'hCAFEF00D));

    // Kind change of a node: HEC offset 0x5F
    h     = tb_hdr(1, 5, 3, 0, 1, 0, 5, 16'h0010);
    built = tb_build(h, 64'h0);
    if ((tb_hec(h) ^ tb_hec(h ^ 40'hC0_0000_0000)) !== 8'h5F) begin
      failures++;
      $error("kind change HEC offset is not 5F");
    end

    // Only phase 0 of an idle stream holds a good header
    begin
      logic [8*32-1:0] stream;
      int good;
      stream = {tb_idle(), tb_idle()};
      good = 0;
      for (int ph = 0; ph < 16; ph++) begin
        hbytes = stream[8*32-1-8*ph-:40];
        if (tb_hec(hbytes) == stream[8*32-1-8*ph-40-:8]) begin
          good++;
          if (ph != 0) begin
            failures++;
            $error("idle stream has a good header at phase %0d", ph);
          end
        end
      end
      if (good != 1) begin
        failures++;
        $error("idle stream phase 0 header not good");
      end
    end

    // Cross-check against the design package on random headers
    for (int i = 0; i < 2000; i++) begin
      hdr_t        hd;
      logic [63:0] pay;
      logic [15:0] seed;
      hd   = hdr_t'({$urandom, $urandom_range(0, 255)});
      pay  = {$urandom, $urandom};
      seed = crc16_hdr(hd);
      if (hec_of(hd) !== tb_hec(hd) || seed !== tb_crc16_seed(hd)
          || scramble_key(seed) !== tb_key(seed)
          || crc16_payload(seed, pay) !== tb_crc16_pay(seed, pay)) begin
        failures++;
        $error("package functions differ on header %010h", hd);
        break;
      end
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d vector checks failed", failures);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
