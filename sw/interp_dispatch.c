// Threaded bytecode interpreter

#include <stdint.h>

enum opcode {
  OP_PUSH,
  OP_LOAD,
  OP_STORE,
  OP_ADD,
  OP_SUB,
  OP_MUL,
  OP_AND,
  OP_LESS,
  OP_JUMP,
  OP_JUMP_ZERO,
  OP_HALT,
};

enum variable {
  VAR_I,
  VAR_SUM,
  VAR_ODD,
  VAR_COUNT,
};

#define LIMIT 180

// sum = sum of i * i + (i & 1) * 3, odd = count of odd i, for i < LIMIT
static const int32_t program[] = {
  OP_PUSH, 0, OP_STORE, VAR_I,
  OP_PUSH, 0, OP_STORE, VAR_SUM,
  OP_PUSH, 0, OP_STORE, VAR_ODD,
  // loop: 12
  OP_LOAD, VAR_I, OP_PUSH, LIMIT, OP_LESS, OP_JUMP_ZERO, 59,
  OP_LOAD, VAR_I, OP_LOAD, VAR_I, OP_MUL,
  OP_LOAD, VAR_SUM, OP_ADD, OP_STORE, VAR_SUM,
  OP_LOAD, VAR_I, OP_PUSH, 1, OP_AND, OP_JUMP_ZERO, 50,
  OP_LOAD, VAR_SUM, OP_PUSH, 3, OP_ADD, OP_STORE, VAR_SUM,
  OP_LOAD, VAR_ODD, OP_PUSH, 1, OP_ADD, OP_STORE, VAR_ODD,
  // even: 50
  OP_LOAD, VAR_I, OP_PUSH, 1, OP_ADD, OP_STORE, VAR_I,
  OP_JUMP, 12,
  // done: 59
  OP_HALT,
};

static int32_t variables[4];

static void interpret(const int32_t *code)
{
  static void *const dispatch[] = {
    [OP_PUSH] = &&op_push,
    [OP_LOAD] = &&op_load,
    [OP_STORE] = &&op_store,
    [OP_ADD] = &&op_add,
    [OP_SUB] = &&op_sub,
    [OP_MUL] = &&op_mul,
    [OP_AND] = &&op_and,
    [OP_LESS] = &&op_less,
    [OP_JUMP] = &&op_jump,
    [OP_JUMP_ZERO] = &&op_jump_zero,
    [OP_HALT] = &&op_halt,
  };
  int32_t stack[16];
  int32_t *top = stack;
  const int32_t *pc = code;

#define NEXT goto *dispatch[*pc++]
  NEXT;

op_push:
  *top++ = *pc++;
  NEXT;
op_load:
  *top++ = variables[*pc++];
  NEXT;
op_store:
  variables[*pc++] = *--top;
  NEXT;
op_add:
  top--;
  top[-1] += top[0];
  NEXT;
op_sub:
  top--;
  top[-1] -= top[0];
  NEXT;
op_mul:
  top--;
  top[-1] *= top[0];
  NEXT;
op_and:
  top--;
  top[-1] &= top[0];
  NEXT;
op_less:
  top--;
  top[-1] = top[-1] < top[0];
  NEXT;
op_jump:
  pc = code + *pc;
  NEXT;
op_jump_zero:
  if (*--top == 0) {
    pc = code + *pc;
  } else {
    pc++;
  }
  NEXT;
op_halt:
  return;
#undef NEXT
}

int main(void)
{
  int32_t sum = 0;
  int32_t odd = 0;

  interpret(program);

  // Check against the same sums in C
  for (int32_t i = 0; i < LIMIT; i++) {
    sum += i * i + (i & 1) * 3;
    odd += i & 1;
  }
  return (variables[VAR_SUM] != sum) | ((variables[VAR_ODD] != odd) << 1);
}
