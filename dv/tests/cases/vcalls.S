// Virtual calls through tables of function pointers

#include "common.h"

#define ENTITY_SIZE 16
#define ENTITIES    20
#define FRAMES      20

TEST_BEGIN

  .text
main:
  li s1, FRAMES
frame:
  // Update pass: one indirect call per entity through its class table
  la s2, entities
  li s3, ENTITIES
1:
  mv a0, s2
  ld t0, 0(s2)
  ld t1, 0(t0)
  jalr t1
  addi s2, s2, ENTITY_SIZE
  addi s3, s3, -1
  bnez s3, 1b

  // Draw pass: the second slot of each table, from a different call site
  la s2, entities
  li s3, ENTITIES
2:
  mv a0, s2
  ld t0, 0(s2)
  ld t1, 8(t0)
  jalr t1
  addi s2, s2, ENTITY_SIZE
  addi s3, s3, -1
  bnez s3, 2b

  addi s1, s1, -1
  bnez s1, frame
  TEST_PASS

  // Player: counts its frames
  .balign 32
player_update:
  ld t2, 8(a0)
  addi t2, t2, 1
  sd t2, 8(a0)
  ret
player_draw:
  addi a2, a2, 1
  ret

  // Enemy: asks the player entity for its state through a nested virtual call
  .balign 32
enemy_update:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  la a0, entities
  ld t0, 0(a0)
  ld t1, 8(t0)
  jalr t1
  ld a0, 0(sp)
  ld ra, 8(sp)
  addi sp, sp, 16
  ld t2, 8(a0)
  add t2, t2, a2
  sd t2, 8(a0)
  ret
enemy_draw:
  addi a3, a3, 1
  ret

  // Bullet: turns into a prop after a few frames, which changes the target
  // of its entity's calls from the next pass on
  .balign 32
bullet_update:
  ld t2, 8(a0)
  addi t2, t2, 1
  sd t2, 8(a0)
  andi t2, t2, 7
  bnez t2, 3f
  la t2, class_prop
  sd t2, 0(a0)
3:
  ret
bullet_draw:
  c.addi a4, 1
  c.jr ra

  // Prop: a tail call through an indirect jump, and it turns back into a
  // bullet after a few frames
  .balign 32
prop_update:
  ld t2, 8(a0)
  addi t2, t2, 1
  sd t2, 8(a0)
  andi t2, t2, 3
  bnez t2, 4f
  la t2, class_bullet
  sd t2, 0(a0)
4:
  la t1, shared_tail
  jr t1
prop_draw:
  ret

  .balign 32
shared_tail:
  addi a5, a5, 1
  ret

  .data
  .balign 8
class_player: .dword player_update, player_draw
class_enemy:  .dword enemy_update, enemy_draw
class_bullet: .dword bullet_update, bullet_draw
class_prop:   .dword prop_update, prop_draw

  // Entity 0 is the player
  .balign 16
entities:
  .dword class_player, 0
  .dword class_enemy, 0
  .dword class_enemy, 1
  .dword class_bullet, 2
  .dword class_bullet, 5
  .dword class_bullet, 0
  .dword class_prop, 1
  .dword class_enemy, 3
  .dword class_bullet, 3
  .dword class_prop, 2
  .dword class_bullet, 6
  .dword class_enemy, 0
  .dword class_bullet, 1
  .dword class_bullet, 4
  .dword class_prop, 0
  .dword class_bullet, 7
  .dword class_enemy, 2
  .dword class_prop, 3
  .dword class_bullet, 2
  .dword class_bullet, 0

  // Marks the program as one that must cause overrides
  .globl af_expect_override
  .set af_expect_override, 1

TEST_END
