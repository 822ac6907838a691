// =============================================================================
// mix_parse.c : table-driven tokenizer over generated text
// =============================================================================

typedef unsigned long u64;

#define TEXT   3072
#define PASSES 1

enum { C_SPACE, C_DIGIT, C_ALPHA, C_PUNCT, C_END, CLASSES };
enum { S_IDLE, S_NUMBER, S_WORD, S_SYMBOL, STATES };

static unsigned char text[TEXT + 1];
static unsigned char char_class[256];
static unsigned char next_state[STATES][CLASSES];
static u64           counts[STATES];
volatile u64         result[4];

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
static void make_tables(void)
{
  static const unsigned char row[STATES][CLASSES] = {
    { S_IDLE, S_NUMBER, S_WORD, S_SYMBOL, S_IDLE },
    { S_IDLE, S_NUMBER, S_WORD, S_SYMBOL, S_IDLE },
    { S_IDLE, S_WORD,   S_WORD, S_SYMBOL, S_IDLE },
    { S_IDLE, S_NUMBER, S_WORD, S_SYMBOL, S_IDLE },
  };

  for (int c = 0; c < 256; c++)
    char_class[c] = C_PUNCT;
  for (int c = 'a'; c <= 'z'; c++)
    char_class[c] = C_ALPHA;
  for (int c = 'A'; c <= 'Z'; c++)
    char_class[c] = C_ALPHA;
  char_class['_'] = C_ALPHA;
  for (int c = '0'; c <= '9'; c++)
    char_class[c] = C_DIGIT;
  char_class[' '] = C_SPACE;
  char_class['\n'] = C_SPACE;
  char_class['\t'] = C_SPACE;
  char_class[0] = C_END;

  for (int s = 0; s < STATES; s++)
    for (int c = 0; c < CLASSES; c++)
      next_state[s][c] = row[s][c];
}

// -----------------------------------------------------------------------------
// Text generator
// -----------------------------------------------------------------------------
static void make_text(u64 seed)
{
  static const char symbols[] = "+-*/=<>(),;{}";
  u64 x = seed;
  int i = 0;

  while (i < TEXT) {
    int kind;
    int length;

    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    kind = (int)(x & 7);
    length = 1 + (int)((x >> 8) & 7);
    for (int k = 0; k < length && i < TEXT; k++) {
      u64 pick = x >> (16 + 4 * k);
      if (kind < 3)
        text[i++] = (unsigned char)('0' + pick % 10);
      else if (kind < 6)
        text[i++] = (unsigned char)('a' + (pick & 15) + ((k & 1) ? 10 : 0));
      else
        text[i++] = (unsigned char)symbols[pick % 13];
    }
    if (i < TEXT)
      text[i++] = ((x >> 60) == 0) ? '\n' : ' ';
  }
  text[TEXT] = 0;
}

// -----------------------------------------------------------------------------
// Tokenizer
// -----------------------------------------------------------------------------
static u64 scan(void)
{
  u64 number_sum = 0;
  u64 word_hash = 0;
  u64 value = 0;
  u64 hash = 5381;
  int state = S_IDLE;

  for (const unsigned char *p = text;; p++) {
    int c = *p;
    int cls = char_class[c];
    int next = next_state[state][cls];

    if (next != state) {
      counts[state]++;
      if (state == S_NUMBER)
        number_sum += value;
      else if (state == S_WORD)
        word_hash ^= hash;
      value = 0;
      hash = 5381;
    }
    if (next == S_NUMBER)
      value = value * 10 + (u64)(c - '0');
    else if (next == S_WORD)
      hash = (hash << 5) + hash + (u64)c;
    else if (next == S_SYMBOL)
      counts[S_SYMBOL] += (u64)c;
    state = next;
    if (cls == C_END)
      break;
  }
  return number_sum ^ (word_hash << 1);
}

int main(void)
{
  u64 total = 0;

  make_tables();
  for (int p = 0; p < PASSES; p++) {
    make_text(0x3c6ef372fe94f82bull + (u64)p);
    total += scan();
  }

  result[0] = total;
  result[1] = counts[S_NUMBER];
  result[2] = counts[S_WORD];
  result[3] = counts[S_SYMBOL];
  return 0;
}
