// Key builder of one lane
//
// A key slot reads its VRF binding and samples its port binding at stage 0,
// and picks its profile at stage 2, when the binding word returns. Stage 3
// selects the header bytes of the LPM, reverse-path, ACL and exact-match keys,
// and stage 4 masks the exact-match key and runs the CRC trees, so keys leave
// at ST_KB_KEYS and hashes at ST_KB_HASH.
module ar_key_builder
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_slot_if.use_slot slot,
    ar_cfg_if.use_cfg   cfg,
    ar_rd_if.req        vrf_bind_rd,
    ar_kb_if.kb         kb
);

  typedef struct packed {
    logic              valid;
    logic [HDR_W-1:0]  hdr;
    logic [PORT_W-1:0] port;
    logic [PROF_W-1:0] profile;
    bind_t             port_bind;
  } bind_stage_t;

  typedef struct packed {
    logic              valid;
    logic              dbe;
    logic [HDR_W-1:0]  hdr;
    logic [PORT_W-1:0] port;
    profile_t          profile;
  } select_stage_t;

  typedef struct packed {
    logic                 valid;
    logic                 dbe;
    logic                 em_en;
    logic                 em_double;
    logic [1:0]           em_class;
    logic [KEY_W-1:0]     em_key;
    logic [KEY_W-1:0]     em_mask;
    logic [HDR_W-1:0]     hdr;
    logic [HDR_BYTES-1:0] ecmp_bytes;
    logic [HDR_BYTES-1:0] cpu_bytes;
    source_e [2:0]        precedence;
  } hash_stage_t;

  logic slot_is_key;
  bind_stage_t stage1;
  bind_stage_t stage2;

  bind_t vrf_bind;
  logic [PROF_W-1:0] profile_index;
  select_stage_t stage3;

  // Only the top 16 bytes of a shifted header form an address
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HDR_W-1:0] hdr_shifted;
  logic [HDR_W-1:0] rpf_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [127:0] lpm_window;
  logic [127:0] rpf_window;
  logic [127:0] lpm_address;
  logic [127:0] rpf_address;
  rpf_mode_e rpf_mode;
  rpf_action_e rpf_action;
  logic [KEY_W-1:0] acl_selected;
  logic [KEY_W-1:0] em_selected;
  kb_keys_t keys_q;
  hash_stage_t stage4;

  logic [KEY_W-1:0] em_key;
  logic [HDR_W-1:0] ecmp_message;
  logic [HDR_W-1:0] cpu_message;
  logic [NUM_EM_TABLES-1:0][HASH_W-1:0] em_hash;
  logic [HASH_W-1:0] ecmp_hash;
  logic [HASH_W-1:0] cpu_hash;
  kb_hash_t hash_q;

  // Bindings at stage 0
  assign slot_is_key = slot.slot.kind == SLOT_KEY;
  assign vrf_bind_rd.en = slot_is_key;
  assign vrf_bind_rd.addr = slot.slot.vrf;

  always_ff @(posedge clk) begin
    stage1.valid     <= slot_is_key;
    stage1.hdr       <= slot.slot.hdr;
    stage1.port      <= slot.slot.port;
    stage1.profile   <= slot.slot.profile;
    stage1.port_bind <= cfg.port_bind[slot.slot.port];
    stage2           <= stage1;
    if (!rst_n) begin
      stage1.valid <= 1'b0;
      stage2.valid <= 1'b0;
    end
  end

  // Profile choice at stage 2
  assign vrf_bind = bind_t'(vrf_bind_rd.data);

  always_comb begin
    if (vrf_bind.valid) profile_index = vrf_bind.profile;
    else if (stage2.port_bind.valid) profile_index = stage2.port_bind.profile;
    else profile_index = stage2.profile;
  end

  always_ff @(posedge clk) begin
    stage3.valid   <= stage2.valid;
    stage3.dbe     <= stage2.valid && vrf_bind_rd.dbe;
    stage3.hdr     <= stage2.hdr;
    stage3.port    <= stage2.port;
    stage3.profile <= cfg.profile[profile_index];
    if (!rst_n) stage3.valid <= 1'b0;
  end

  assign kb.acl_root_set = stage3.profile.w0.acl_set;

  // Byte selection at stage 3
  assign hdr_shifted = stage3.hdr << (8 * stage3.profile.w0.lpm_offset);
  assign lpm_window = hdr_shifted[HDR_W-1-:128];
  assign rpf_shifted = stage3.hdr << (8 * stage3.profile.w0.rpf_offset);
  assign rpf_window = rpf_shifted[HDR_W-1-:128];
  assign lpm_address = stage3.profile.w0.lpm_v6 ? lpm_window : {96'b0, lpm_window[127-:32]};
  assign rpf_address = stage3.profile.w0.lpm_v6 ? rpf_window : {96'b0, rpf_window[127-:32]};

  // Reverse-path settings, code 3 of the mode reading as off and of the action as drop.
  // A key whose binding read failed has no trusted profile, so its check is off.
  always_comb begin
    rpf_mode = stage3.profile.w0.rpf_mode;
    if (!(rpf_mode inside {RPF_LOOSE, RPF_STRICT}) || stage3.dbe) rpf_mode = RPF_OFF;
    rpf_action = stage3.profile.w0.rpf_action;
    if (!(rpf_action inside {RPF_PUNT, RPF_MARK})) rpf_action = RPF_DROP;
  end

  ar_byte_select u_acl_select (
      .hdr(stage3.hdr),
      .sel(stage3.profile.w0.acl_sel),
      .key(acl_selected)
  );

  ar_byte_select u_em_select (
      .hdr(stage3.hdr),
      .sel(stage3.profile.w0.em_sel),
      .key(em_selected)
  );

  always_ff @(posedge clk) begin
    keys_q.valid             <= stage3.valid;
    keys_q.lpm_en            <= stage3.profile.w0.lpm_en;
    keys_q.lpm_v6            <= stage3.profile.w0.lpm_v6;
    keys_q.lpm_key           <= lpm_address;
    keys_q.acl_en            <= stage3.profile.w0.acl_en;
    keys_q.acl_set           <= stage3.profile.w0.acl_set;
    keys_q.acl_key           <= acl_selected & stage3.profile.w2.acl_mask;
    keys_q.dbe               <= stage3.dbe;

    keys_q.rpf_en            <= rpf_mode != RPF_OFF;
    keys_q.rpf_mode          <= rpf_mode;
    keys_q.rpf_allow_default <= stage3.profile.w0.rpf_allow_default;
    keys_q.rpf_action        <= rpf_action;
    keys_q.rpf_queue         <= stage3.profile.w0.rpf_queue;
    keys_q.rpf_port          <= stage3.port;
    keys_q.rpf_key           <= rpf_address;

    stage4.valid             <= stage3.valid;
    stage4.dbe               <= stage3.dbe;
    stage4.em_en             <= stage3.profile.w0.em_en;
    stage4.em_double         <= stage3.profile.w0.em_double;
    stage4.em_class          <= stage3.profile.w0.em_class;
    stage4.em_key            <= em_selected;
    stage4.em_mask           <= stage3.profile.w1.em_mask;
    stage4.hdr               <= stage3.hdr;
    stage4.ecmp_bytes        <= stage3.profile.w1.ecmp_bytes;
    stage4.cpu_bytes         <= stage3.profile.w1.cpu_bytes;
    stage4.precedence        <= stage3.profile.w0.precedence;

    if (!rst_n) begin
      keys_q.valid <= 1'b0;
      stage4.valid <= 1'b0;
    end
  end

  assign kb.keys = keys_q;

  // Masks and hashes at stage 4
  // A single-width key is the top 160 bits, so the rest never reaches the hashes
  assign em_key = stage4.em_key & stage4.em_mask
      & (stage4.em_double ? {KEY_W{1'b1}} : {{EM_HALF_W{1'b1}}, {EM_SINGLE_LSB{1'b0}}});

  for (genvar i = 0; i < HDR_BYTES; i++) begin : g_hash_byte
    assign ecmp_message[HDR_W-1-8*i-:8] = stage4.ecmp_bytes[i] ? stage4.hdr[HDR_W-1-8*i-:8] : 8'h00;
    assign cpu_message[HDR_W-1-8*i-:8] = stage4.cpu_bytes[i] ? stage4.hdr[HDR_W-1-8*i-:8] : 8'h00;
  end

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_em_crc
    ar_crc16 #(
        .MESSAGE_W(KEY_W),
        .POLY(POLY_EM[t])
    ) u_crc (
        .message(em_key),
        .crc(em_hash[t])
    );
  end

  ar_crc16 #(
      .MESSAGE_W(HDR_W),
      .POLY(POLY_ECMP)
  ) u_ecmp_crc (
      .message(ecmp_message),
      .crc(ecmp_hash)
  );

  ar_crc16 #(
      .MESSAGE_W(HDR_W),
      .POLY(POLY_CPU)
  ) u_cpu_crc (
      .message(cpu_message),
      .crc(cpu_hash)
  );

  always_ff @(posedge clk) begin
    hash_q.valid      <= stage4.valid;
    hash_q.em_en      <= stage4.em_en;
    hash_q.em_double  <= stage4.em_double;
    hash_q.em_class   <= stage4.em_class;
    hash_q.em_key     <= em_key;
    hash_q.em_hash    <= em_hash;
    hash_q.ecmp_hash  <= ecmp_hash;
    hash_q.cpu_hash   <= cpu_hash;
    hash_q.precedence <= stage4.precedence;
    hash_q.dbe        <= stage4.dbe;
    if (!rst_n) hash_q.valid <= 1'b0;
  end

  assign kb.hash = hash_q;

endmodule
