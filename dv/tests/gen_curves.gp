\\ Edwards and Montgomery test curves

\\ Print x in lower-case hex
hex(x) = {
  my(symbols = "0123456789abcdef", v, s = "");
  if (x == 0, return("0"));
  v = digits(x, 16);
  for (i = 1, #v, s = concat(s, Vec(symbols)[v[i] + 1]));
  s
};

\\ Return a random prime of the given bits with p = res mod m
randprime_mod(bits, m, res) = {
  my(p);
  while (1,
    p = 2^(bits - 1) + random(2^(bits - 1));
    p = p - p % m + res;
    if (p >= 2^(bits - 1) && p < 2^bits && ispseudoprime(p), return(p)));
};

\\ Weierstrass model [a4, a6] of B v^2 = u^3 + A u^2 + u
mont_weier(A, B) = [(3 - A^2) / (3 * B^2), (2 * A^3 - 9 * A) / (27 * B^3)];

\\ Map a Weierstrass point back to the Montgomery curve
weier_mont(P, A, B) = [B * P[1] - A / 3, B * P[2]];

\\ Montgomery constants of -x^2 + y^2 = 1 + d x^2 y^2
ed_mont(d) = [2 * (1 - d) / (1 + d), -4 / (1 + d)];

\\ Add two points of -x^2 + y^2 = 1 + d x^2 y^2
ed_add(P, Q, d) = {
  my(t = d * P[1] * Q[1] * P[2] * Q[2]);
  [(P[1] * Q[2] + P[2] * Q[1]) / (1 + t), (P[2] * Q[2] + P[1] * Q[1]) / (1 - t)]
};

\\ Multiply by double and add in Edwards coordinates
ed_mul(P, k, d) = {
  my(R = [0 * d, 1 + 0 * d], b = binary(k));
  for (i = 1, #b, R = ed_add(R, R, d); if (b[i], R = ed_add(R, P, d)));
  R
};

\\ Stop the run with a message
fail(name, what) = error(Str("gen_curves: ", name, ": ", what));

\\ Check every property of a curve line and print it
emit(name, form, p, c, gx, gy, n, h) = {
  my(F, W, E, N, twist, P, R, T, one = Mod(1, p));
  if (!isprime(p), fail(name, "p is not prime"));
  if (#binary(p) < 160 || #binary(p) > 521, fail(name, "p width"));
  if (!isprime(n), fail(name, "n is not prime"));
  if (#binary(n) < 160, fail(name, "n below 160 bits"));
  if (h != 4 && h != 8, fail(name, "cofactor"));
  if (c <= 0 || c >= p || gx >= p || gy >= p, fail(name, "value not below p"));
  if (form == "E",
    if (p % 4 != 1, fail(name, "p is not 1 mod 4"));
    if (kronecker(c, p) != -1 || c == p - 1, fail(name, "d is a square or -1"));
    if (-(gx * one)^2 + (gy * one)^2 != 1 + c * (gx * gy * one)^2, fail(name, "G not on the curve"));
    R = ed_mul([gx * one, gy * one], n, c * one);
    if (R != [0, 1] * one, fail(name, "n G is not (0, 1)"));
    F = ed_mont(c * one),
  \\ else M
    if ((c * one)^2 == 4, fail(name, "A^2 = 4"));
    if ((gy * one)^2 != (gx * one)^3 + c * (gx * one)^2 + gx * one, fail(name, "G not on the curve"));
    F = [c * one, one]);
  W = mont_weier(F[1], F[2]);
  E = ellinit([lift(W[1]), lift(W[2])], p);
  N = ellcard(E);
  if (N != h * n, fail(name, Str("curve order ", N, " is not h n")));
  if (form == "E",
    P = [gx * one, gy * one];
    P = [(1 + P[2]) / (1 - P[2]), (1 + P[2]) / ((1 - P[2]) * P[1])];
    P = [P[1] / F[2] + F[1] / (3 * F[2]), P[2] / F[2]],
    P = [gx * one, gy * one];
    P = [P[1] + F[1] / 3, P[2]]);
  if (!ellisoncurve(E, lift(P)) || ellorder(E, lift(P), N) != n, fail(name, "G does not map to a point of order n"));
  twist = 2 * p + 2 - N;
  if (form == "M",
    if (n^2 <= 16 * p || (p + 1 - N)^2 > 4 * p, fail(name, "n^2 > 16 p fails"));
    T = ellinit(elltwist(E), p);
    for (i = 1, 4, if (ellmul(T, random(T), twist) != [0], fail(name, "twist order"))));
  printf("%s %s %s %s %s %s %s %d %s\n", name, form, hex(p), hex(c), hex(gx), hex(gy), hex(n), h,
    if (form == "M", hex(twist), "-"));
};

\\ Find a point of order n on the Weierstrass model and map it back
base_point(E, F, h, n) = {
  my(P);
  while (1,
    P = ellmul(E, random(E), h);
    if (P != [0] && ellmul(E, P, n) == [0], return(weier_mont(P * Mod(1, E.p), F[1], F[2]))));
};

\\ Search for a random curve of the form and prime and print it
search(name, form, p, seed) = {
  my(one = Mod(1, p), c, F, W, E, N, h, n, G, tries = 0, start = getabstime());
  setrand(seed);
  while (1,
    tries++;
    c = 2 + random(p - 3);
    if (form == "E",
      if (kronecker(c, p) != -1, next);
      F = ed_mont(c * one),
      if ((c * one)^2 == 4, next);
      F = [c * one, one]);
    W = mont_weier(F[1], F[2]);
    E = ellinit([lift(W[1]), lift(W[2])], p);
    N = ellsea(E, 2);
    if (N == 0, next);
    h = 2^valuation(N, 2);
    n = N / h;
    if (h != 4 && h != 8, next);
    if (!ispseudoprime(n), next);
    G = base_point(E, F, h, n);
    if (form == "E", G = [G[1] / G[2], (G[1] - 1) / (G[1] + 1)]);
    printf("# %s: %d candidates, %d ms\n", name, tries, getabstime() - start);
    emit(name, form, p, c, lift(G[1]), lift(G[2]), n, h);
    return);
};

\\ Search with a fresh prime of the given bits and residue
search_random(name, form, bits, m, res, seed) = {
  setrand(seed);
  search(name, form, randprime_mod(bits, m, res), seed + 1);
};

\\ Print the named curves of RFC 8032 and RFC 7748
named() = {
  my(p = 2^255 - 19, l = 2^252 + 27742317777372353535851937790883648493, q = 2^448 - 2^224 - 1);
  emit("edwards25519", "E", p, lift(Mod(-121665, p) / 121666),
    15112221349535400772501151409588531511454012693041857206046113283949847762202,
    46316835694926478169428394003475163141307993866256225615783033603165251855960, l, 8);
  emit("curve25519", "M", p, 486662, 9,
    14781619447589544791020593568409986887264606134616475288964881837755586237401, l, 8);
  emit("curve448", "M", q, 156326, 5,
    355293926785568175264127502063783334808976399387714271831880898435169088786967410002932673765864550910142774147268105838985595290606362,
    2^446 - 13818066809895115352007386748515426880336692474882178609894547503885, 4);
};
