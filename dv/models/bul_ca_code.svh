// C/A code generator

class bul_ca_code;
  // G2 phase selector taps, PRN 1 to 32
  static const
  int
  Tap1[32] = '{
      2,
      3,
      4,
      5,
      1,
      2,
      1,
      2,
      3,
      2,
      3,
      5,
      6,
      7,
      8,
      9,
      1,
      2,
      3,
      4,
      5,
      6,
      1,
      4,
      5,
      6,
      7,
      8,
      1,
      2,
      3,
      4
  };
  static const
  int
  Tap2[32] = '{
      6,
      7,
      8,
      9,
      9,
      10,
      8,
      9,
      10,
      3,
      4,
      6,
      7,
      8,
      9,
      10,
      4,
      5,
      6,
      7,
      8,
      9,
      3,
      6,
      7,
      8,
      9,
      10,
      6,
      7,
      8,
      9
  };

  static bit chips[32][1023];
  static bit built = 0;

  // Run both shift registers for every PRN
  static function void build();
    bit [10:1] g1, g2;
    bit feedback1, feedback2;
    if (built) return;
    for (int p = 0; p < 32; p++) begin
      g1 = '1;
      g2 = '1;
      for (int n = 0; n < 1023; n++) begin
        chips[p][n] = g1[10] ^ (g2[Tap1[p]] ^ g2[Tap2[p]]);
        feedback1 = g1[3] ^ g1[10];
        feedback2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        g1 = {g1[9:1], feedback1};
        g2 = {g2[9:1], feedback2};
      end
    end
    built = 1;
  endfunction

  // Return the code bit of a PRN (1 to 32) at a chip index
  static function bit chip(int prn, int index);
    build();
    index = index % 1023;
    if (index < 0) index += 1023;
    return chips[prn-1][index];
  endfunction

  // Return the chip as +1 for bit 0 and -1 for bit 1
  static function int value(int prn, int index);
    return chip(prn, index) ? -1 : 1;
  endfunction

  // Pack the first ten chips as in the ICD octal listing
  static function int first_ten(int prn);
    int word = 0;
    for (int n = 0; n < 10; n++) word = (word << 1) | int'(chip(prn, n));
    return word;
  endfunction
endclass
