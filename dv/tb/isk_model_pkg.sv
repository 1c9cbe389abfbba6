// Reference model imports
package isk_model_pkg;
  import "DPI-C" function void isk_model_seed(input longint seed);
  import "DPI-C" function int isk_model_urandom(input int range);
  import "DPI-C" function int isk_model_curve_count();
  import "DPI-C" function int isk_model_curve_index(input string name);
  import "DPI-C" function string isk_model_curve_name(input int idx);
  import "DPI-C" function int isk_model_curve_named(input int idx);
  import "DPI-C" function int isk_model_curve_random(input int idx);
  import "DPI-C" function int isk_model_curve_even(
    input int idx,
    input int a_class
  );
  import "DPI-C" function int isk_model_order_curve_count();
  import "DPI-C" function string isk_model_order_curve_name(input int which);
  import "DPI-C" function int isk_model_order_curve(input int which);
  import "DPI-C" function int isk_model_order_certain(input int handle);
  import "DPI-C" function int isk_model_gen_order(
    input int handle,
    input int opcode,
    input int order_code,
    input int kind
  );
  import "DPI-C" function string isk_model_curve_field(
    input int handle,
    input int field
  );
  import "DPI-C" function int isk_model_curve_bits(
    input int handle,
    input int of_n
  );
  import "DPI-C" function int isk_model_curve_same(
    input int first,
    input int second
  );
  import "DPI-C" function int isk_model_predict(
    input int handle,
    input int opcode,
    input int flags,
    input string op0,
    input string op1,
    input string op2,
    input string op3
  );
  import "DPI-C" function string isk_model_result();
  import "DPI-C" function int isk_model_allowed(input int status);
  import "DPI-C" function int isk_model_load_handle();
  import "DPI-C" function void isk_model_gen(
    input int handle,
    input int opcode,
    input int flags,
    input int kind,
    input int digest_len
  );
  import "DPI-C" function string isk_model_operand(input int k);
  import "DPI-C" function void isk_model_gen_modexp(
    input int m_bits,
    input int m_kind,
    input int b_kind,
    input int e_bits,
    input int e_kind
  );
  import "DPI-C" function int isk_model_gen_hit();

  // Build F: key records, entropy stream and result checks
  import "DPI-C" function void isk_model_set_full(input int full);
  import "DPI-C" function int isk_model_full();
  import "DPI-C" function string isk_model_message();
  import "DPI-C" function int isk_model_key_set(
    input int slot,
    input string hex
  );
  import "DPI-C" function void isk_model_key_clear();
  import "DPI-C" function int isk_model_key_id(input int slot);
  import "DPI-C" function void isk_model_key_assign(
    input int slot,
    input int id
  );
  import "DPI-C" function int isk_model_key_valid_mask();
  import "DPI-C" function string isk_model_key_hex(input int id);
  import "DPI-C" function void isk_model_set_slot(input int slot);
  import "DPI-C" function int isk_model_predicted_key();
  import "DPI-C" function string isk_model_gen_key(
    input int handle,
    input int kind
  );
  import "DPI-C" function void isk_model_rng_seed(input longint seed);
  import "DPI-C" function longint isk_model_rng_draw();
  import "DPI-C" function void isk_model_rng_arrive(input longint word);
  import "DPI-C" function longint isk_model_rng_count();
  import "DPI-C" function longint isk_model_rng_word(input longint offset);
  import "DPI-C" function int isk_model_draw_words(
    input int handle,
    input int of_n
  );
  import "DPI-C" function string isk_model_zero_draw(
    input int handle,
    input int of_n
  );
  import "DPI-C" function longint isk_model_match_offset();
  import "DPI-C" function int isk_model_redraw();
  import "DPI-C" function int isk_model_check_sign(
    input int handle,
    input int key,
    input string digest,
    input string result,
    input longint lo,
    input longint hi
  );
  import "DPI-C" function int isk_model_check_ecdh(
    input int handle,
    input int key,
    input string peer,
    input string result
  );
  import "DPI-C" function int isk_model_check_keygen(
    input int handle,
    input int key,
    input string result,
    input longint lo,
    input longint hi
  );

  // Generator variants
  localparam int GenValid = 0;
  localparam int GenRZero = 1;
  localparam int GenSZero = 2;
  localparam int GenREqN = 3;
  localparam int GenSGeN = 4;
  localparam int GenFlipSig = 5;
  localparam int GenFlipDigest = 6;
  localparam int GenOffCurve = 7;
  localparam int GenQRange = 8;
  localparam int GenForgedR = 9;
  localparam int GenInfinity = 10;
  localparam int GenPEqQ = 11;
  localparam int GenQEqG = 12;
  localparam int GenQNegG = 13;
  localparam int GenXGeN = 14;
  localparam int GenForgedPN = 15;
  localparam int GenPadded = 16;
  localparam int GenZero = 17;
  localparam int GenMax = 18;
  localparam int GenSame = 19;
  localparam int GenNegated = 20;
  localparam int GenWide = 21;
  localparam int GenKinds = 22;

  // Key kinds of isk_model_gen_key
  localparam int KeyRandom = 0;
  localparam int KeyOne = 1;
  localparam int KeyNMinus1 = 2;
  localparam int KeyZero = 3;
  localparam int KeyN = 4;
  localparam int KeyWide = 5;
  localparam int KeyPadded = 6;
  // Kinds for a curve of even order, outside the random draw: P = T and Q = T, P = G k + T and
  // Q = T, P = T and Q = G k + T, where T has order two
  localparam int GenTwo = 22;
  localparam int GenPlusTwo = 23;
  localparam int GenTwoPlus = 24;

  // A valid signature whose x(u1 G + u2 Q) is below n, from isk_model_gen_order
  localparam int GenXBelowN = 25;

  // MODEXP operand kinds of isk_model_gen_modexp
  localparam int ModOdd = 0;
  localparam int ModEven = 1;
  localparam int ModOne = 2;
  localparam int ModZero = 3;
  localparam int ModOnes = 4;
  localparam int BaseRandom = 0;
  localparam int BaseZero = 1;
  localparam int BaseOne = 2;
  localparam int BaseMMinus1 = 3;
  localparam int BaseM = 4;
  localparam int BaseAboveM = 5;
  localparam int ExpRandom = 0;
  localparam int ExpZero = 1;
  localparam int ExpEmpty = 2;
  localparam int ExpOne = 3;
  localparam int ExpTwo = 4;
  localparam int ExpOnes = 5;

  // Edwards and Montgomery forms: the case file's curves, CTX_LOAD faults, ED_VERIFY digests, XDH and tags
  import "DPI-C" function int isk_model_em_load(input string path);
  import "DPI-C" function string isk_model_em_name(input int idx);
  import "DPI-C" function int isk_model_em_index(input string name);
  import "DPI-C" function int isk_model_em_curve(input int idx);
  import "DPI-C" function int isk_model_curve_form(input int handle);
  import "DPI-C" function int isk_model_curve_cofactor(input int handle);
  import "DPI-C" function int isk_model_eddsa_context(input int handle);
  import "DPI-C" function void isk_model_set_cofactor(input int h);
  import "DPI-C" function int isk_model_em_load_fault(
    input int handle,
    input int which
  );
  import "DPI-C" function int isk_model_em_load_form();
  import "DPI-C" function string isk_model_ed_digest(
    input string signature,
    input string key,
    input string message
  );
  import "DPI-C" function string isk_model_ed_message();
  import "DPI-C" function longint isk_model_ed_evp_verdicts();
  import "DPI-C" function string isk_model_curve_tag(input int handle);
  import "DPI-C" function string isk_model_xdh(
    input int handle,
    input string scalar,
    input string u
  );

  // Operand kinds of E and M raw commands
  localparam int EmValid = 0;
  localparam int EmNeutral = 1;
  localparam int EmNegate = 2;
  localparam int EmOrder2 = 3;
  localparam int EmOrder4 = 4;
  localparam int EmOffCurve = 5;
  localparam int EmRange = 6;
  localparam int EmScalarRange = 7;
  localparam int EmTwist = 8;
  localparam int EmTorsion = 9;
  localparam int EmOddLength = 10;
  localparam int EmZeroScalar = 11;
  localparam int EmSame = 12;
  localparam int EmKinds = 13;

  // ED_VERIFY kinds
  localparam int EdValid = 32;
  localparam int EdBadMessage = 33;
  localparam int EdBadR = 34;
  localparam int EdBadS = 35;
  localparam int EdSEqL = 36;
  localparam int EdSAboveL = 37;
  localparam int EdAHigh = 38;
  localparam int EdRHigh = 39;
  localparam int EdAX0Sign = 40;
  localparam int EdABad = 41;
  localparam int EdASmall = 42;
  localparam int EdRSmall = 43;
  localparam int EdAMixed = 44;
  localparam int EdLenA = 45;
  localparam int EdLenSig = 46;
  localparam int EdLenDigest = 47;
  localparam int EdRIdentity = 48;
  localparam int EdKindsEnd = 49;

  // CTX_LOAD faults of isk_model_em_load_fault
  localparam int LoadGood = 0;
  localparam int LoadHOther = 12;
  localparam int LoadFaults = 18;
  localparam string LoadFaultNames[LoadFaults] = '{
      "none",
      "FORM 3",
      "p even",
      "p + 2",
      "coefficient 0",
      "coefficient -1",
      "coefficient 4",
      "coefficient not below p",
      "Gx not below p",
      "G off the curve",
      "n + 2",
      "h 0",
      "other h",
      "coefficient +-2",
      "n of 159 bits",
      "n two bits above p",
      "G of odd length",
      "the other form"
  };
endpackage
