// aes_test_fips: AES unit test aes_fips: the published example vectors of FIPS-197,
// "Advanced Encryption Standard (AES)": appendix B (cipher example, AES-128) and appendix C
// (C.1 AES-128, C.2 AES-192, C.3 AES-256), typed in, for the key sizes the configuration
// supports (a size AES_KS_MASK lacks is skipped and the run says so).
// 1. The reference model agrees with the typed-in values (a check of the bench itself).
// 2. Each vector alone into the idle unit, with the unused key bits zero and then noise:
//    output equal to the published ciphertext at the least latency the specification gives
//    (57 unrolled; 1 + 4*Nr iterative); a lone bypass token at its least latency (57 or 3).
// 3. All vectors back to back in rotating order, bypass tokens between them, repeated:
//    mixed key sizes in flight, order and companion fields kept.
class aes_test_fips extends aes_test;

  typedef struct {
    string        name;
    key_size_e    ks;
    logic [255:0] key;
    logic [127:0] pt;
    logic [127:0] ct;
  } vec_t;

  vec_t vecs[$];

  function new(aes_cfg cfg, virtual tb_aes_if vif);
    super.new(cfg, vif);
  endfunction

  function void add(string name, key_size_e ks, logic [255:0] key, logic [127:0] pt,
                    logic [127:0] ct);
    vec_t v;
    v.name = name;
    v.ks   = ks;
    v.key  = key;
    v.pt   = pt;
    v.ct   = ct;
    if (cfg.supports(ks)) vecs.push_back(v);
    else
      tb_report::info(
          $sformatf("%s skipped: %s not supported by this configuration", name, aes_cfg::ks_name(ks)
          ));
  endfunction

  // Key with its unused low bits filled with noise (the unit ignores them).
  function logic [255:0] noisy_key(vec_t v);
    logic [255:0] k;
    logic [255:0] noise;
    k     = v.key;
    noise = {aes_tok::rand_blk(), aes_tok::rand_blk()};
    case (v.ks)
      KS_128:  k[127:0] = noise[127:0];
      KS_192:  k[63:0] = noise[63:0];
      default: ;
    endcase
    return k;
  endfunction

  // One token alone into the idle unit; its latency must be the least one.
  task alone(aes_tok t);
    drv.push(t);
    drain(1000);
    tb_report::check(int'(t.out_cycle - t.acc_cycle) == int'(cfg.lat_min(t.cipher, t.ks)),
                     $sformatf(
                     "%s alone: latency %0d, expected %0d",
                     t.describe(),
                     t.out_cycle - t.acc_cycle,
                     cfg.lat_min(
                         t.cipher, t.ks
                     )
                     ));
  endtask

  task body();
    aes_tok t;
    int unsigned n;
    // FIPS-197, appendix B (cipher example) and appendix C (example vectors).
    add("FIPS-197 appendix B", KS_128, {128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h0},
        128'h3243f6a8885a308d313198a2e0370734, 128'h3925841d02dc09fbdc118597196a0b32);
    add("FIPS-197 appendix C.1", KS_128, {128'h000102030405060708090a0b0c0d0e0f, 128'h0},
        128'h00112233445566778899aabbccddeeff, 128'h69c4e0d86a7b0430d8cdb78070b4c55a);
    add("FIPS-197 appendix C.2", KS_192, {
        192'h000102030405060708090a0b0c0d0e0f1011121314151617, 64'h0},
        128'h00112233445566778899aabbccddeeff, 128'hdda97ca4864cdfe06eaf70a0ec0d7191);
    add("FIPS-197 appendix C.3", KS_256,
        256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f,
        128'h00112233445566778899aabbccddeeff, 128'h8ea2b7ca516745bfeafc49904b496089);
    tb_report::check(vecs.size() != 0, "no vector for the supported key sizes");
    // 1. The model against the typed-in values.
    foreach (vecs[k]) begin
      tb_report::check(jice_aes_ref::encrypt(vecs[k].key, vecs[k].ks, vecs[k].pt) == vecs[k].ct,
                       $sformatf("reference model disagrees with %s", vecs[k].name));
    end
    // 2. Alone, unused key bits zero and noise; a lone bypass token.
    foreach (vecs[k]) begin
      alone(aes_tok::published(vecs[k].name, vecs[k].key, vecs[k].ks, vecs[k].pt, vecs[k].ct));
      alone(aes_tok::published(
            {vecs[k].name, ", key noise"}, noisy_key(vecs[k]), vecs[k].ks, vecs[k].pt, vecs[k].ct));
    end
    alone(aes_tok::rand_bypass());
    // 3. Back to back, rotating, with bypass tokens between.
    n = 0;
    for (int unsigned r = 0; r < 16; r++) begin
      for (int unsigned k = 0; k < vecs.size(); k++) begin
        vec_t v;
        v = vecs[(k+r)%vecs.size()];
        t = aes_tok::published(v.name, (r % 2 == 1) ? noisy_key(v) : v.key, v.ks, v.pt, v.ct);
        drv.push(t);
        n++;
        if ((r + k) % 3 == 0) drv.push(aes_tok::rand_bypass());
      end
    end
    drain(10000);
    tb_report::check(sb.n_pub == 2 * vecs.size() + n, $sformatf(
                     "%0d published vectors checked, expected %0d", sb.n_pub, 2 * vecs.size() + n));
  endtask

endclass : aes_test_fips
